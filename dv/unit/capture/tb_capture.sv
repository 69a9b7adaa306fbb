// Capture test

module tb_capture;

  localparam real AdcRate = 20.3685e6;
  localparam real IfFreq = 4.57e6;
  localparam real SettleTime = 2.0e-6;
  localparam int Target = 360;
  localparam int Loss = 16;
  localparam int Deadband = 4;
  localparam int Multiple = 6;
  localparam int Learn = 3;
  localparam int Period = 2000;
  localparam int DcOffset = 60;
  localparam int Latency = 28;
  localparam int BurstLength = 20;
  localparam int TrainInterval = 3000;
  localparam int TrainBurst = 16;
  localparam int ImpulseMax = 1024;
  localparam int LongBurst = 407;
  localparam int LongerBurst = 1500;
  localparam int SubBursts = 8;
  localparam int SubBurstSpacing = 61;
  localparam int DenseSpacing = 350;
  localparam int SourceA = 10000;
  localparam int SourceB = 7000;
  localparam int SourceBOffset = 3100;
  localparam int JitterRms = 10;
  localparam real FadeRate = 80.0;
  localparam real FadeDepthDb = 30.0;
  localparam int FadeCycles = 4;
  localparam int FadeSpanLimit = 65536;
  localparam int FadeClipLimit = 64;
  localparam int LoopSum = 64;
  localparam int LoopLeak = 1024;
  localparam real LoopClamp = 15.0;
  localparam int WindowLength = 256;
  localparam int FadeCodeBand = 3;
  localparam real FadeClipRate = 2.2e-4;
  localparam int RayleighPaths = 16;
  localparam int RayleighStep = 16;
  localparam real RayleighSeconds = 0.5;
  localparam int RayleighBand = 20;
  localparam real RayleighClipRate = 6.0e-4;
  localparam real ClipFreeDb = 20.0 * $log10(2047.0 / (real'(Target) * 2.0 * $sqrt(2.0)));
  localparam longint MaxCycles = 50_000_000;

  string test_name;
  int seed;
  int errors;
  longint cycle;

  logic clk = 1'b0;
  logic rst;

  always #24.548 clk = ~clk;

  logic [57:0] cfg;
  logic enable;
  logic [11:0] adc_data;
  logic [11:0] m_sample;
  logic m_blank;
  logic [7:0] tuner_gain;
  logic [57:0] status;

  ool_capture u_dut (
      .clk       (clk),
      .rst       (rst),
      .cfg       (cfg),
      .enable    (enable),
      .adc_data  (adc_data),
      .m_sample  (m_sample),
      .m_blank   (m_blank),
      .tuner_gain(tuner_gain),
      .status    (status)
  );

  // Antenna and impulse sources
  int blank_misses;
  real antenna_rms;
  real gain_db;
  real burst_level;
  real burst_rms;
  real floor_rms;
  real wanted_rms;
  int noise_seed;
  bit fading;
  real fade_ratio;
  bit rayleigh;
  real rayleigh_gain;
  real rayleigh_freq[RayleighPaths];
  real rayleigh_phase[RayleighPaths];
  longint sample_index;
  int clips_seen;
  bit injected[$];
  bit clipped[$];
  int signal_clips_flagged;

  wire [7:0] status_gain = status[7:0];
  wire [15:0] status_clips = status[39:24];
  wire [15:0] status_impulses = status[55:40];
  wire status_learned = status[56];
  wire status_loss = status[57];

  task automatic fail(string text);
    errors++;
    if (errors < 20) $error("%s", text);
  endtask

  function automatic logic [57:0] make_cfg(bit tracking);
    logic [57:0] word;
    word = '0;
    word[11:0] = 12'(Target);
    word[23:12] = 12'(Loss);
    word[27:24] = 4'(Deadband);
    word[31:28] = 4'(Multiple);
    word[32] = 1'b1;
    word[33] = tracking;
    word[49:34] = 16'(Period);
    word[53:50] = 4'b0001;
    word[57:54] = 4'(Learn);
    return word;
  endfunction

  function automatic real antenna(longint n);
    real t;
    real value;
    t = real'(n) / AdcRate;
    value = 0.0;
    value += $sin(2.0 * 3.14159265 * (IfFreq - 2.1e6) * t + 0.3);
    value += $sin(2.0 * 3.14159265 * (IfFreq - 0.7e6) * t + 1.9);
    value += $sin(2.0 * 3.14159265 * (IfFreq + 0.9e6) * t + 4.1);
    value += $sin(2.0 * 3.14159265 * (IfFreq + 2.3e6) * t + 2.6);
    return value * antenna_rms / $sqrt(2.0);
  endfunction

  // Two-ray fading envelope with unit mean power and nulls FadeDepthDb below
  // its peak, the first null half a cycle from the start of the fade
  function automatic real fade(longint n);
    real phase;
    real re;
    real im;
    phase = 2.0 * 3.14159265 * FadeRate * real'(n) / AdcRate;
    re = 1.0 + fade_ratio * $cos(phase);
    im = fade_ratio * $sin(phase);
    return $sqrt((re * re + im * im) / (1.0 + fade_ratio * fade_ratio));
  endfunction

  // Flat Rayleigh fading from a sum of sinusoids with unit mean power
  function automatic real rayleigh_envelope(longint n);
    real t;
    real re;
    real im;
    t  = real'(n) / AdcRate;
    re = 0.0;
    im = 0.0;
    for (int k = 0; k < RayleighPaths; k++) begin
      re += $cos(2.0 * 3.14159265 * rayleigh_freq[k] * t + rayleigh_phase[k]);
      im += $sin(2.0 * 3.14159265 * rayleigh_freq[k] * t + rayleigh_phase[k]);
    end
    return $sqrt((re * re + im * im) / real'(RayleighPaths));
  endfunction

  // Tuner and ADC: the gain settles to the code with a first-order transient
  always @(posedge clk) begin
    real wanted_db;
    real value;
    int  code;
    if (rst) begin
      gain_db = (96 - 160) * 0.25;
    end else begin
      wanted_db = (real'(tuner_gain) - 160.0) * 0.25;
      gain_db   = gain_db + (wanted_db - gain_db) * (1.0 - $exp(-1.0 / (AdcRate * SettleTime)));
    end
    value = antenna(sample_index);
    if (wanted_rms != 0.0) value = value + wanted_rms * real'($dist_normal(noise_seed, 0, 1000000)) / 1.0e6;
    if (fading) value = value * fade(sample_index);
    if (rayleigh) begin
      if (sample_index % RayleighStep == 0) rayleigh_gain = rayleigh_envelope(sample_index);
      value = value * rayleigh_gain;
    end
    if (floor_rms != 0.0) value = value + floor_rms * real'($dist_normal(noise_seed, 0, 1000000)) / 1.0e6;
    if (burst_rms != 0.0) value = value + burst_rms * real'($dist_normal(noise_seed, 0, 1000000)) / 1.0e6;
    value = value * $pow(10.0, gain_db / 20.0) + DcOffset;
    if (burst_level != 0.0) begin
      value = value + ((sample_index % 2 == 0) ? burst_level : -burst_level);
    end
    code = int'(value);
    if (code > 2047) code = 2047;
    if (code < -2048) code = -2048;
    if (code == 2047 || code == -2048) clips_seen++;
    adc_data <= 12'(code);
    injected.push_back(burst_level != 0.0 || burst_rms != 0.0);
    clipped.push_back(code == 2047 || code == -2048);
    sample_index++;

    // Check that every burst sample comes out blanked, in this process so that
    // the latency does not depend on the simulator's order of processes
    if (injected.size() > Latency) begin
      bit burst_sample;
      burst_sample = injected.pop_front();
      if (burst_sample && !m_blank) blank_misses++;
      if (clipped.pop_front() && !burst_sample && m_blank) signal_clips_flagged++;
    end
  end

  // Note overloads and blanked samples
  bit overload_seen;
  int blanked_count;
  always @(posedge clk) begin
    if (!rst && u_dut.overload_reg) overload_seen = 1'b1;
    if (!rst && m_blank) blanked_count++;
  end

  // Measure the output power over unblanked samples
  real power_sum;
  real mean_sum;
  int  power_count;

  always @(posedge clk) begin
    if (!rst && !m_blank) begin
      power_sum += real'($signed(m_sample)) ** 2;
      mean_sum += real'($signed(m_sample));
      power_count++;
    end
  end

  task automatic run(int samples);
    repeat (samples) @(posedge clk);
  endtask

  function automatic real measured_db();
    return 10.0 * $log10(power_sum / power_count / (Target * Target));
  endfunction

  task automatic start_measure();
    power_sum = 0.0;
    mean_sum = 0.0;
    power_count = 0;
  endtask

  // Samples that the tracking loop takes to step a power error of error_db
  // down to within high_db above or below the target. The sum of the errors
  // leaks by 1/LoopLeak a window and steps at LoopSum, so an error e takes
  // -LoopLeak ln(1 - LoopSum / (LoopLeak e)) windows a step, and one PERIOD
  // at least. A quarter is added for window noise.
  function automatic int loop_time(real error_db, real high_db);
    real error;
    real step_time;
    real total;
    total = 0.0;
    while (error_db > high_db || error_db < -high_db) begin
      error = $pow(10.0, error_db / 10.0) - 1.0;
      if (error > LoopClamp) error = LoopClamp;
      if (error < 0.0) error = -error;
      if (error * real'(LoopLeak) <= real'(LoopSum)) break;
      step_time = -real'(LoopLeak * WindowLength) * $ln(
          1.0 - real'(LoopSum) / (real'(LoopLeak) * error));
      if (step_time < real'(Period)) step_time = real'(Period);
      total += step_time;
      error_db += (error_db > 0.0) ? -0.25 : 0.25;
    end
    return int'(1.25 * total);
  endfunction

  // The same into the dead band, with the eight good measurements of
  // converge() on top
  function automatic int tracking_limit(real error_db);
    real high_db;
    high_db = 10.0 * $log10(real'(16 + Deadband) / 16.0);
    return loop_time(error_db, high_db) + 8 * 1024;
  endfunction

  // Let the tracking loop finish from the edge of the dead band, so that it
  // steps no more while the input holds
  task automatic settle_loop();
    int wait_time;
    wait_time = loop_time(10.0 * $log10(real'(16 + Deadband) / 16.0), 0.0);
    run(wait_time);
    $display("[%0t] %s: loop settled at code %0d after %0d samples", $time, test_name, tuner_gain,
             wait_time);
  endtask

  // Wait until the output power sits in the dead band for several windows
  task automatic converge(string what, int limit);
    int  waited;
    int  good;
    real level;
    waited = 0;
    good   = 0;
    while (good < 8 && waited < limit) begin
      start_measure();
      run(1024);
      waited += 1024;
      level = measured_db();
      if (level < 10.0 * $log10(
              real'(16 - Deadband) / 16.0
          ) || level > 10.0 * $log10(
              real'(16 + Deadband) / 16.0
          )) begin
        good = 0;
      end else begin
        good++;
      end
    end
    $display("[%0t] %s: code %0d, level %.2f dB after %0d samples", $time, what, tuner_gain, level,
             waited);
    if (good < 8) fail($sformatf("%s: AGC did not settle within %0d samples", what, limit));
  endtask

  // Count gain changes and check the spacing while tracking
  longint last_change;
  int changes;
  logic [7:0] last_gain;
  bit watch_tracking;
  bit allow_attack;
  int attacks;

  always @(posedge clk) begin
    if (!rst && tuner_gain != last_gain) begin
      if (watch_tracking && allow_attack && tuner_gain == last_gain - 8'd8) begin
        attacks++;
      end else begin
        if (watch_tracking) begin
          if (cycle - last_change < Period) fail("tracking steps closer than PERIOD");
          if (tuner_gain != last_gain + 8'd1 && tuner_gain != last_gain - 8'd1) begin
            fail($sformatf("tracking step from %0d to %0d", last_gain, tuner_gain));
          end
        end
        last_change = cycle;
      end
      changes++;
    end
    last_gain <= tuner_gain;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $error("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $finish;
    end
  end

  // A 20 us noise burst at 30 times the antenna RMS, ahead of the tuner
  task automatic long_burst(int length);
    logic [7:0] code;
    logic [15:0] impulses;
    int power_before;
    int power_after;
    code = tuner_gain;
    impulses = status_impulses;
    power_before = int'(status[23:8]);
    blank_misses = 0;
    changes = 0;
    $display("[%0t] %s: noise burst of %0d samples at 30 times the RMS", $time, test_name,
             length);
    overload_seen = 1'b0;
    burst_rms = 30.0 * antenna_rms;
    run(length);
    burst_rms = 0.0;
    run(Latency + 16);
    if (blank_misses != 0)
      fail($sformatf("%0d of %0d long-burst samples not blanked", blank_misses, length));
    run(2048);
    power_after = int'(status[23:8]);
    $display("[%0t] %s: reference power %0d before, %0d after, code %0d to %0d", $time, test_name,
             power_before, power_after, code, tuner_gain);
    if (real'(power_after) > 1.26 * real'(power_before) || real'(power_after) < real'(power_before) / 1.26)
      fail($sformatf("long burst moved the reference power from %0d to %0d", power_before,
                     power_after));
    if (changes != 0 || tuner_gain != code) fail("long burst moved the gain code");
    if (status_impulses - impulses != 16'd1)
      fail($sformatf("long burst counted as %0d impulses", status_impulses - impulses));
    if (overload_seen) fail("long burst taken as an overload");
  endtask

  // Replay deep fades, tracking from the first null on, and check that the
  // clipping after each return ends within FadeSpanLimit samples of its first
  // clip, holds at most FadeClipLimit clipped samples and is never learned as
  // an impulse train
  task automatic fading_test();
    longint cycle_length;
    longint first_clip;
    longint last_clip;
    longint worst;
    int most;
    int clips;
    int blanked;
    int code_low;
    int code_high;
    int bad;
    cycle_length = longint'(AdcRate / FadeRate);
    fade_ratio = (1.0 - $pow(10.0, -FadeDepthDb / 20.0)) / (1.0 + $pow(10.0, -FadeDepthDb / 20.0));
    cfg = make_cfg(1'b0);
    antenna_rms = antenna_rms / 4.0;
    converge("before the fades", 60000);
    fading = 1'b1;
    sample_index = 0;
    worst = 0;
    most = 0;
    bad = 0;
    $display("[%0t] %s: %0d fades of %.0f dB at %.0f Hz, tracking from the first null", $time,
             test_name, FadeCycles, FadeDepthDb, FadeRate);
    for (int k = 0; k < FadeCycles; k++) begin
      first_clip = -1;
      last_clip = -1;
      clips = 0;
      blanked = 0;
      code_low = tuner_gain;
      code_high = tuner_gain;
      for (longint i = 0; i < cycle_length; i++) begin
        @(posedge clk);
        if (k == 0 && i == cycle_length / 2) begin
          $display("[%0t] %s: tracking from code %0d at the null", $time, test_name, tuner_gain);
          cfg = make_cfg(1'b1);
        end
        if (adc_data == 12'h7ff || adc_data == 12'h800) begin
          if (first_clip < 0) first_clip = i;
          last_clip = i;
          clips++;
        end
        if (m_blank) blanked++;
        if (int'(tuner_gain) < code_low) code_low = tuner_gain;
        if (int'(tuner_gain) > code_high) code_high = tuner_gain;
        if (status_learned) bad++;
      end
      $display("[%0t] %s: fade %0d: code %0d to %0d, %0d clipped samples over %0d samples, %0d blanked",
               $time, test_name, k, code_low, code_high, clips,
               first_clip < 0 ? 0 : last_clip - first_clip + 1, blanked);
      if (first_clip >= 0 && last_clip - first_clip + 1 > worst) worst = last_clip - first_clip + 1;
      if (clips > most) most = clips;
    end
    fading = 1'b0;
    $display("[%0t] %s: clipping after a fade spans at most %0d samples (limit %0d) with at most %0d clips (limit %0d)",
             $time, test_name, worst, FadeSpanLimit, most, FadeClipLimit);
    if (worst > FadeSpanLimit)
      fail($sformatf("clipping after a fade spans %0d samples, limit %0d", worst, FadeSpanLimit));
    if (most > FadeClipLimit)
      fail($sformatf("%0d clipped samples after a fade, limit %0d", most, FadeClipLimit));
    if (bad != 0) fail("clipping after a fade was learned as an impulse train");
  endtask

  // Count one sample of a fading run: clips, blanks and the code's range
  task automatic tally_sample(ref longint samples, ref int clips, ref int blanked, ref int code_low,
                              ref int code_high);
    @(posedge clk);
    samples++;
    if (adc_data == 12'h7ff || adc_data == 12'h800) clips++;
    if (m_blank) blanked++;
    if (int'(tuner_gain) < code_low) code_low = tuner_gain;
    if (int'(tuner_gain) > code_high) code_high = tuner_gain;
  endtask

  // Settle on a noise-like signal, track, and replay four deep fades: the code
  // stays in its band, the signal clips no more often than the headroom
  // allows, and none of its own clipped samples is flagged
  task automatic fading_noise_test();
    longint cycle_length;
    longint samples;
    int clips;
    int blanked;
    int settled;
    int code_low;
    int code_high;
    logic [15:0] impulses;
    cycle_length = longint'(AdcRate / FadeRate);
    fade_ratio = (1.0 - $pow(10.0, -FadeDepthDb / 20.0)) / (1.0 + $pow(10.0, -FadeDepthDb / 20.0));
    cfg = make_cfg(1'b0);
    antenna_rms = 0.0;
    wanted_rms = real'(Target) / $pow(10.0, gain_db / 20.0);
    converge("noise-like signal", 60000);
    cfg = make_cfg(1'b1);
    run(16);
    settled = tuner_gain;
    code_low = settled;
    code_high = settled;
    clips = 0;
    blanked = 0;
    samples = 0;
    impulses = status_impulses;
    signal_clips_flagged = 0;
    overload_seen = 1'b0;
    watch_tracking = 1'b1;
    allow_attack = 1'b0;
    fading = 1'b1;
    sample_index = 0;
    $display("[%0t] %s: noise-like signal, %0d fades of %.0f dB at %.0f Hz, tracking from code %0d",
             $time, test_name, FadeCycles, FadeDepthDb, FadeRate, settled);
    for (int k = 0; k < FadeCycles; k++) begin
      for (longint i = 0; i < cycle_length; i++) begin
        tally_sample(samples, clips, blanked, code_low, code_high);
      end
      $display("[%0t] %s: fade %0d: code %0d to %0d, %0d clipped samples so far", $time, test_name,
               k, code_low, code_high, clips);
    end
    fading = 1'b0;
    watch_tracking = 1'b0;
    $display("[%0t] %s: code %0d to %0d against %0d +/- %0d, clip rate %.2e (limit %.1e), %0d blanked, %0d signal clips flagged",
             $time, test_name, code_low, code_high, settled, FadeCodeBand,
             real'(clips) / real'(samples), FadeClipRate, blanked, signal_clips_flagged);
    if (code_low < settled - FadeCodeBand || code_high > settled + FadeCodeBand)
      fail($sformatf("code %0d to %0d in the fades, settled at %0d", code_low, code_high, settled));
    if (real'(clips) / real'(samples) > FadeClipRate)
      fail($sformatf("%0d clipped samples of %0d in the fades", clips, samples));
    if (clips == 0) fail("the signal never clipped, so its clips were not checked");
    if (signal_clips_flagged != 0)
      fail($sformatf("%0d clipped samples of the signal flagged", signal_clips_flagged));
    if (blanked != 0) fail($sformatf("%0d samples blanked without an impulse", blanked));
    if (status_impulses != impulses)
      fail($sformatf("%0d impulses counted in the fades", status_impulses - impulses));
    if (overload_seen) fail("fades taken as an overload");
    if (status_learned) fail("fades learned as an impulse train");
    wanted_rms = 0.0;
  endtask

  // Track a noise-like signal through flat Rayleigh fading at 80 Hz: no
  // attack, the code within RayleighBand of its start, the clip rate within
  // twice the 3e-4 that a floating-point model of the loop gives, and no
  // clipped sample of the signal flagged
  task automatic rayleigh_test();
    longint samples;
    longint length;
    int clips;
    int blanked;
    int settled;
    int code_low;
    int code_high;
    logic [15:0] impulses;
    for (int k = 0; k < RayleighPaths; k++) begin
      rayleigh_freq[k]  = FadeRate * $cos(2.0 * 3.14159265 * real'($urandom_range(9999)) / 10000.0);
      rayleigh_phase[k] = 2.0 * 3.14159265 * real'($urandom_range(9999)) / 10000.0;
    end
    cfg = make_cfg(1'b0);
    antenna_rms = 0.0;
    wanted_rms = real'(Target) / $pow(10.0, gain_db / 20.0);
    converge("noise-like signal before Rayleigh fading", 60000);
    cfg = make_cfg(1'b1);
    run(16);
    settled = tuner_gain;
    code_low = settled;
    code_high = settled;
    clips = 0;
    blanked = 0;
    samples = 0;
    impulses = status_impulses;
    signal_clips_flagged = 0;
    watch_tracking = 1'b1;
    allow_attack = 1'b0;
    sample_index = 0;
    rayleigh_gain = rayleigh_envelope(0);
    rayleigh = 1'b1;
    length = longint'(RayleighSeconds * AdcRate);
    $display("[%0t] %s: Rayleigh fading at %.0f Hz for %0d samples, tracking from code %0d", $time,
             test_name, FadeRate, length, settled);
    for (longint i = 0; i < length; i++) begin
      tally_sample(samples, clips, blanked, code_low, code_high);
      if (i % 2_000_000 == 1_999_999)
        $display("[%0t] %s: %0d samples, code %0d to %0d, %0d clipped", $time, test_name, i + 1,
                 code_low, code_high, clips);
    end
    rayleigh = 1'b0;
    watch_tracking = 1'b0;
    $display("[%0t] %s: Rayleigh code %0d to %0d against %0d +/- %0d, clip rate %.2e (limit %.1e), %0d blanked, %0d signal clips flagged",
             $time, test_name, code_low, code_high, settled, RayleighBand,
             real'(clips) / real'(samples), RayleighClipRate, blanked, signal_clips_flagged);
    if (code_low < settled - RayleighBand || code_high > settled + RayleighBand)
      fail($sformatf("code %0d to %0d in Rayleigh fading, settled at %0d", code_low, code_high,
                     settled));
    if (real'(clips) / real'(samples) > RayleighClipRate)
      fail($sformatf("%0d clipped samples of %0d in Rayleigh fading", clips, samples));
    if (signal_clips_flagged != 0)
      fail($sformatf("%0d clipped samples of the signal flagged in Rayleigh fading",
                     signal_clips_flagged));
    if (status_impulses != impulses)
      fail($sformatf("%0d impulses counted in Rayleigh fading", status_impulses - impulses));
    wanted_rms = 0.0;
  endtask

  task automatic burst(real level);
    burst_level = level;
    run(BurstLength);
    burst_level = 0.0;
  endtask

  // Clipping bursts at one offset each from a grid of spacing samples,
  // outside tracking with noise at the target. Returns the burst at which
  // the train was learned, or -1.
  task automatic train_run(string what, int spacing, int offsets[], int count,
                           output int learned_burst);
    logic [15:0] impulses;
    int previous;
    int start;
    learned_burst = -1;
    impulses = status_impulses;
    previous = 0;
    for (int k = 0; k < count; k++) begin
      start = k * spacing + offsets[k];
      run(start - previous);
      burst_level = 4000.0;
      run(TrainBurst);
      burst_level = 0.0;
      previous = start + TrainBurst;
      run(Latency);
      previous += Latency;
      if (status_learned && learned_burst < 0) learned_burst = k + 1;
    end
    run(spacing);
    if (status_learned && learned_burst < 0) learned_burst = count;
    $display("[%0t] %s: %s, %0d bursts, %0d impulses counted, learned at burst %0d", $time,
             test_name, what, count, status_impulses - impulses, learned_burst);
    if (status_impulses - impulses != 16'(count))
      fail($sformatf("%s: %0d impulses counted, expected %0d", what, status_impulses - impulses,
                     count));
  endtask

  // Train learning from the last four burst starts only
  task automatic train_test();
    int learned_burst;
    cfg = make_cfg(1'b0);
    antenna_rms = 0.0;
    wanted_rms = real'(Target) / $pow(10.0, gain_db / 20.0);
    converge("noise at the target", 60000);

    // Too short a period, but every other start 3,000 apart
    train_run("every 1,500 samples", 1500, '{0}, 12, learned_burst);
    if (learned_burst >= 0) fail("train every 1,500 samples learned");
    run(8 * 4096);

    // Alternate offsets, so that only starts two apart are evenly spaced
    train_run("every 3,000 samples with offsets 0, +60, -60", 3000, '{0, 60, -60, 60, -60, 60, -60, 60, -60, 60, -60, 60}, 12,
              learned_burst);
    if (learned_burst >= 0) fail("train with alternating offsets of 60 samples learned");
    run(8 * 4096);

    // A train within the tolerance is still learned at the fourth burst
    train_run("every 3,000 samples with offsets 0, +5, -5", 3000, '{0, 5, -5, 5, -5, 5, -5, 5}, 8,
              learned_burst);
    if (learned_burst != Learn + 1)
      fail($sformatf("train within the tolerance learned at burst %0d, expected %0d",
                     learned_burst, Learn + 1));
    wanted_rms = 0.0;
  endtask

  initial begin
    logic [7:0] code;
    logic [15:0] impulses;
    logic [15:0] clips;
    int clips_before;
    int bursts;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "capture";
    errors = 0;
    cycle = 0;
    sample_index = 0;
    burst_level = 0.0;
    burst_rms = 0.0;
    floor_rms = 0.0;
    wanted_rms = 0.0;
    noise_seed = seed;
    fading = 1'b0;
    fade_ratio = 0.0;
    rayleigh = 1'b0;
    rayleigh_gain = 1.0;
    blank_misses = 0;
    changes = 0;
    watch_tracking = 1'b0;
    allow_attack = 1'b0;
    antenna_rms = 126.0;
    enable = 1'b1;
    cfg = make_cfg(1'b0);
    rst = 1'b1;
    run(8);
    rst <= 1'b0;

    // Flat Rayleigh fading while tracking runs as a test of its own
    if (test_name == "capture_rayleigh") begin
      rayleigh_test();
      if (errors == 0) $display("PASS %s", test_name);
      else $error("FAIL %s: %0d errors", test_name, errors);
      $finish;
    end

    // Train learning as a test of its own
    if (test_name == "capture_train") begin
      train_test();
      if (errors == 0) $display("PASS %s", test_name);
      else $error("FAIL %s: %0d errors", test_name, errors);
      $finish;
    end

    // Too low, then DC
    $display("[%0t] %s: input 25 dB below target", $time, test_name);
    converge("from too low", 60000);
    start_measure();
    run(8192);
    $display("[%0t] %s: output mean %.2f with an ADC offset of %0d", $time, test_name,
             mean_sum / power_count, DcOffset);
    if (mean_sum / power_count > 2.0 || mean_sum / power_count < -2.0) fail("DC not removed");

    // Too high, with sustained clipping
    $display("[%0t] %s: input 30 dB above target", $time, test_name);
    code = tuner_gain;
    antenna_rms = 126.0 * 32.0;
    run(ImpulseMax + 200);
    if (tuner_gain > code - 8) fail("no fast attack on sustained clipping");
    converge("from too high", 60000);

    // Loss and return, the second time over a noise floor of about 3 LSB
    for (int k = 0; k < 2; k++) begin
      code = tuner_gain;
      $display("[%0t] %s: input lost at code %0d%s", $time, test_name, code,
               k == 1 ? " over a noise floor" : "");
      antenna_rms = 0.0;
      floor_rms = (k == 1) ? 3.0 / $pow(10.0, gain_db / 20.0) : 0.0;
      run(20000);
      if (!status_loss) fail("loss not reported");
      if (tuner_gain != code) fail($sformatf("code moved to %0d during loss", tuner_gain));
      impulses = status_impulses;
      overload_seen = 1'b0;
      blanked_count = 0;
      antenna_rms = 126.0 * 32.0;
      floor_rms = 0.0;
      run(1000);
      blank_misses = 0;
      burst(4000.0);
      run(2000 - BurstLength);
      if (tuner_gain != code)
        fail($sformatf("code %0d after return, %0d before loss", tuner_gain, code));
      if (status_loss) fail("loss still reported after return");
      if (overload_seen) fail("return from loss taken as an overload");
      if (blank_misses != 0) fail("burst after return from loss not blanked");
      if (status_impulses - impulses != 16'd1)
        fail($sformatf("return from loss counted %0d impulses, expected the burst alone",
                       status_impulses - impulses));
      $display("[%0t] %s: %0d samples blanked after return", $time, test_name, blanked_count);
      if (blanked_count > 2 * BurstLength + 32)
        fail($sformatf("%0d samples blanked after return", blanked_count));
      converge("after return", 20000);
    end

    // Tracking: one step per PERIOD and a stable code inside the dead band
    cfg = make_cfg(1'b1);
    run(16);
    watch_tracking = 1'b1;
    $display("[%0t] %s: tracking, input up by 2 dB", $time, test_name);
    antenna_rms = antenna_rms * 1.26;
    converge("tracking step", tracking_limit(10.0 * $log10(1.26 * 1.26 * real'(16 + Deadband) / 16.0)));
    settle_loop();
    changes = 0;
    run(30000);
    if (changes != 0) fail($sformatf("code moved %0d times after the loop settled", changes));

    // A loss right after a trough leaves the reference at the trough, so the
    // return is one long burst. It must turn into an overload, which stops
    // the flags, and the reference must follow again.
    begin
      real level;
      int late_blanked;
      $display("[%0t] %s: tracking, loss after a trough at -26 dB", $time, test_name);
      code = tuner_gain;
      level = antenna_rms;
      antenna_rms = level * $pow(10.0, -26.0 / 20.0);
      run(1024);
      antenna_rms = 0.0;
      run(20000);
      overload_seen = 1'b0;
      blanked_count = 0;
      changes = 0;
      antenna_rms = level;
      run(ImpulseMax + 1024);
      late_blanked = blanked_count;
      run(8192);
      late_blanked = blanked_count - late_blanked;
      $display("[%0t] %s: %0d samples blanked after the return, %0d of them late, overload %0d, code %0d to %0d",
               $time, test_name, blanked_count, late_blanked, overload_seen, code, tuner_gain);
      if (!overload_seen) fail("return after a trough not taken as an overload");
      if (blanked_count > ImpulseMax + Latency + 16)
        fail($sformatf("%0d samples blanked after the return from a trough", blanked_count));
      if (late_blanked != 0) fail("samples still blanked long after the return from a trough");
      if (tuner_gain != code) fail("return after a trough moved the gain code");
    end

    // Long noise bursts: every sample blanked, reference and code unmoved
    long_burst(LongBurst);
    long_burst(600);
    long_burst(1018);

    // A longer noise burst is an overload: the attacks take codes, and the code
    // of its start comes back once the input is found far under the target
    $display("[%0t] %s: noise burst of %0d samples at 30 times the RMS", $time, test_name,
             LongerBurst);
    code = tuner_gain;
    watch_tracking = 1'b0;
    overload_seen = 1'b0;
    blank_misses = 0;
    burst_rms = 30.0 * antenna_rms;
    run(LongerBurst);
    burst_rms = 0.0;
    run(Latency + 16);
    $display("[%0t] %s: code %0d before, %0d after the burst, %0d burst samples not blanked", $time,
             test_name, code, tuner_gain, blank_misses);
    if (!overload_seen) fail("longer burst not taken as an overload");
    if (tuner_gain >= code) fail("no attack on the longer burst");
    begin
      int waited;
      waited = 0;
      while (tuner_gain != code && waited < 8192) begin
        run(1);
        waited++;
      end
      $display("[%0t] %s: code %0d restored %0d samples after the burst", $time, test_name,
               tuner_gain, waited);
      if (tuner_gain != code)
        fail($sformatf("code %0d after the longer burst, %0d before", tuner_gain, code));
    end
    run(4096);
    watch_tracking = 1'b1;

    // A burst of short clipping bursts 3 us apart is one impulse
    $display("[%0t] %s: %0d clipping bursts %0d samples apart", $time, test_name, SubBursts,
             SubBurstSpacing);
    code = tuner_gain;
    impulses = status_impulses;
    blank_misses = 0;
    changes = 0;
    overload_seen = 1'b0;
    for (int k = 0; k < SubBursts; k++) begin
      burst(4000.0);
      run(SubBurstSpacing - BurstLength);
    end
    run(4096);
    if (blank_misses != 0) fail($sformatf("%0d sub-burst samples not blanked", blank_misses));
    if (overload_seen) fail("sub-bursts taken as an overload");
    if (changes != 0 || tuner_gain != code) fail("sub-bursts moved the gain code");
    if (status_impulses - impulses != 16'd1)
      fail($sformatf("sub-bursts counted as %0d impulses", status_impulses - impulses));

    // Clipping impulse train while tracking
    code = tuner_gain;
    impulses = status_impulses;
    clips = status_clips;
    clips_before = clips_seen;
    blank_misses = 0;
    changes = 0;
    bursts = 0;
    $display("[%0t] %s: clipping impulse train every %0d samples", $time, test_name, TrainInterval);
    for (int k = 0; k < 6; k++) begin
      burst(4000.0);
      bursts++;
      run(TrainInterval - BurstLength);
    end
    if (!status_learned) fail("impulse train not learned");
    if (changes != 0 || tuner_gain != code) fail("impulse train moved the gain code");
    if (blank_misses != 0) fail($sformatf("%0d burst samples not blanked", blank_misses));
    if (status_impulses - impulses != 16'(bursts)) begin
      fail($sformatf("impulse count %0d, expected %0d", status_impulses - impulses, bursts));
    end
    if (status_clips - clips != 16'(clips_seen - clips_before)) begin
      fail($sformatf("clip count %0d, expected %0d", status_clips - clips, clips_seen - clips_before
           ));
    end

    // A weak burst inside the predicted window is blanked as well
    $display("[%0t] %s: weak burst in the predicted window", $time, test_name);
    impulses = status_impulses;
    blank_misses = 0;
    burst(500.0);
    run(TrainInterval - BurstLength);
    if (blank_misses != 0) fail("weak burst in the predicted window not blanked");
    if (status_impulses != impulses) fail("weak burst was detected");
    burst(4000.0);
    run(TrainInterval - BurstLength);
    if (!status_learned) fail("train forgotten after one weak burst");

    // The train stops and is forgotten
    $display("[%0t] %s: train stops", $time, test_name);
    run(4 * TrainInterval);
    if (status_learned) fail("stopped train still learned");
    if (changes != 0 || tuner_gain != code) fail("gain code moved during the train");

    // Two sources: the learner finds one train between the bursts of the other
    $display("[%0t] %s: clipping trains every %0d and every %0d samples", $time, test_name,
             SourceA, SourceB);
    code = tuner_gain;
    changes = 0;
    blank_misses = 0;
    begin
      int learned_at;
      int forgotten;
      learned_at = -1;
      forgotten  = 0;
      for (int n = 0; n < 12 * SourceA; n++) begin
        burst_level = ((n % SourceA) < BurstLength ||
                       (n >= SourceBOffset && ((n - SourceBOffset) % SourceB) < BurstLength)) ?
            4000.0 : 0.0;
        @(posedge clk);
        if (status_learned && learned_at < 0) learned_at = n;
        if (!status_learned && learned_at >= 0) forgotten++;
      end
      burst_level = 0.0;
      $display("[%0t] %s: two sources, learned after %0d samples, %0d samples forgotten", $time,
               test_name, learned_at, forgotten);
      if (learned_at < 0 || learned_at > 6 * SourceA) fail("no train learned from two sources");
      if (forgotten != 0) fail("train of two sources forgotten while it ran");
    end
    if (blank_misses != 0) fail($sformatf("%0d two-source burst samples not blanked", blank_misses));
    if (changes != 0 || tuner_gain != code) fail("two sources moved the gain code");
    run(4 * SourceA);
    if (status_learned) fail("stopped two-source train still learned");

    // A train with 0.5 us RMS jitter is learned and kept
    $display("[%0t] %s: clipping train every %0d samples with %0d samples RMS jitter", $time,
             test_name, TrainInterval, JitterRms);
    blank_misses = 0;
    begin
      int jitter;
      int last_jitter;
      int learned_burst;
      int forgotten;
      learned_burst = -1;
      forgotten = 0;
      last_jitter = 0;
      for (int k = 0; k < 24; k++) begin
        burst(4000.0);
        if (status_learned && learned_burst < 0) learned_burst = k;
        if (!status_learned && learned_burst >= 0) forgotten++;
        jitter = $dist_normal(noise_seed, 0, JitterRms);
        run(TrainInterval - BurstLength + jitter - last_jitter);
        last_jitter = jitter;
      end
      $display("[%0t] %s: jittered train learned at burst %0d, forgotten at %0d bursts after", $time,
               test_name, learned_burst, forgotten);
      if (learned_burst < 0 || learned_burst > 8) fail("jittered train not learned within 8 bursts");
      if (forgotten != 0) fail("jittered train forgotten while it ran");
    end
    if (blank_misses != 0) fail($sformatf("%0d jittered burst samples not blanked", blank_misses));
    run(4 * TrainInterval);
    if (status_learned) fail("stopped jittered train still learned");

    // Sparse clipping while tracking: lone clipped samples at irregular
    // intervals of 1,000 to 2,000 samples step the code down one code at a time
    $display("[%0t] %s: tracking, sparse clipping", $time, test_name);
    code = tuner_gain;
    changes = 0;
    for (int k = 0; k < 32; k++) begin
      burst_level = 4000.0;
      run(1);
      burst_level = 0.0;
      run(1000 + $urandom_range(1000));
    end
    $display("[%0t] %s: code %0d to %0d after sparse clipping", $time, test_name, code, tuner_gain);
    if (tuner_gain > code - 2 || tuner_gain < code - 4)
      fail($sformatf("sparse clipping moved the code from %0d to %0d, expected 2 to 4 codes down",
                     code, tuner_gain));
    if (status_learned) fail("sparse clipping learned as a train");
    if (u_dut.overload_reg) fail("sparse clipping taken as an overload");
    converge("after sparse clipping", 60000);

    // Seven lone clipped samples in a short span are no overload, and the
    // eighth within 4,096 samples of the first is one, at any counter phase
    $display("[%0t] %s: tracking, lone clipped samples %0d to %0d apart", $time, test_name,
             DenseSpacing, DenseSpacing + 200);
    code = tuner_gain;
    run($urandom_range(4096));
    overload_seen = 1'b0;
    for (int k = 0; k < 7; k++) begin
      burst_level = 4000.0;
      run(1);
      burst_level = 0.0;
      run(DenseSpacing - 1 + $urandom_range(200));
    end
    if (overload_seen) fail("seven clipped bursts taken as an overload");
    run(16384 + 1000);
    for (int k = 0; k < 8; k++) begin
      if (k == 7 && overload_seen) fail("overload before the eighth clipped burst");
      burst_level = 4000.0;
      run(1);
      burst_level = 0.0;
      run(DenseSpacing - 1 + $urandom_range(200));
    end
    if (!overload_seen) fail("eight clipped bursts within 4,096 samples not taken as an overload");
    run(2 * 4096);

    // Bursts detected by power alone never count towards an overload
    $display("[%0t] %s: tracking, bursts without clipping in a 20 dB fade", $time, test_name);
    antenna_rms = antenna_rms / 10.0;
    run(2048);
    impulses = status_impulses;
    blank_misses = 0;
    overload_seen = 1'b0;
    for (int k = 0; k < 8; k++) begin
      burst(1000.0);
      run(300);
    end
    if (overload_seen) fail("bursts without clipping taken as an overload");
    if (blank_misses != 0) fail($sformatf("%0d unclipped burst samples not blanked", blank_misses));
    if (status_impulses - impulses != 16'd8)
      fail($sformatf("%0d unclipped bursts counted, expected 8", status_impulses - impulses));
    antenna_rms = antenna_rms * 10.0;
    converge("after the bursts without clipping", 60000);

    // Overload while tracking: an input 12 dB over the target clips often but
    // in short runs, and each three clipping windows in a row take an attack
    // step, while the remaining fine steps keep to one per PERIOD
    $display("[%0t] %s: tracking, input 12 dB over the target", $time, test_name);
    code = tuner_gain;
    allow_attack = 1'b1;
    attacks = 0;
    antenna_rms = antenna_rms * 4.0;
    run(4096);
    $display("[%0t] %s: code %0d after 4096 samples, %0d attack steps", $time, test_name,
             tuner_gain, attacks);
    if (tuner_gain > code - 16) fail($sformatf("overload moved the code only from %0d to %0d", code,
                                               tuner_gain));
    converge("overload while tracking", tracking_limit(ClipFreeDb));
    allow_attack = 1'b0;
    antenna_rms = antenna_rms / 4.0;
    converge("back from the overload", tracking_limit(10.0 * $log10(
             real'(16 - Deadband) / 16.0) - 20.0 * $log10(4.0)));

    // Fast attack while tracking
    watch_tracking = 1'b0;
    code = tuner_gain;
    antenna_rms = antenna_rms * 6.0;
    run(ImpulseMax + 200);
    if (tuner_gain > code - 8) fail("no fast attack while tracking");
    converge("attack while tracking", tracking_limit(ClipFreeDb));

    // Reset in mid-traffic with the input at target for the reset code: no
    // detection but a burst, which must be blanked before the first window ends
    $display("[%0t] %s: reset in mid-traffic", $time, test_name);
    antenna_rms = antenna_rms * $pow(10.0, (real'(tuner_gain) - 96.0) * 0.25 / 20.0);
    rst <= 1'b1;
    run(4);
    rst <= 1'b0;
    overload_seen = 1'b0;
    blanked_count = 0;
    run(100);
    blank_misses = 0;
    burst(4000.0);
    run(8192);
    if (overload_seen) fail("input after reset taken as an overload");
    if (blank_misses != 0) fail("burst after reset not blanked");
    if (status_impulses != 16'd1)
      fail($sformatf("%0d impulses after reset, expected the burst alone", status_impulses));
    if (blanked_count > 2 * BurstLength + 32)
      fail($sformatf("%0d samples blanked after reset", blanked_count));
    if (tuner_gain != 8'd96) fail($sformatf("code %0d after reset, expected 96", tuner_gain));

    // Deep fades outside tracking
    fading_test();

    // Deep fades of a noise-like signal while tracking
    fading_noise_test();

    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
