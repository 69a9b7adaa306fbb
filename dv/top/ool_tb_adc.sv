// ADC and tuner model

module ool_tb_adc #(
    parameter int NUM_BRANCHES = 4
) (
    input  logic                      adc_clk,
    input  logic [NUM_BRANCHES*8-1:0] tuner_gain,
    output logic [NUM_BRANCHES*12-1:0] adc_data
);

  localparam real TunerTau = 2.0e-6;
  localparam int ResetCode = 96;

  int fd;
  bit running;
  bit exhausted;
  longint sample_count;
  real sample_period = 1.0 / 20.3685e6;
  real alpha;
  real gain_db[NUM_BRANCHES];
  int code_seen[NUM_BRANCHES];
  int clip_count[NUM_BRANCHES];

  function automatic real code_db(int code);
    return (code - 160) * 0.25;
  endfunction

  // Open the case's antenna signal and start replay
  function automatic void start(string path, real fs_adc);
    fd = $fopen(path, "r");
    if (fd == 0) begin
      ool_tb_pkg::tb_error($sformatf("adc: cannot open %s", path));
      return;
    end
    sample_period = 1.0 / fs_adc;
    alpha = 1.0 - $exp(-sample_period / TunerTau);
    running = 1;
    $display("adc: replaying %s, tuner settling %.4f per sample", path, alpha);
  endfunction

  // Replay the signal again from its first sample
  function automatic void restart(string path);
    if (fd != 0) $fclose(fd);
    fd = 0;
    running = 0;
    exhausted = 0;
    sample_count = 0;
    start(path, 1.0 / sample_period);
  endfunction

  initial begin
    adc_data = '0;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      gain_db[b] = code_db(ResetCode);
      code_seen[b] = ResetCode;
    end
  end

  always @(posedge adc_clk) begin
    logic [63:0] word;
    int code;
    int value;
    real level;
    word = '0;

    // Take the next antenna sample
    if (running && !exhausted) begin
      if ($fscanf(fd, "%h", word) != 1) begin
        exhausted = 1;
        word = '0;
        $display("adc: signal ends after %0d samples", sample_count);
      end else sample_count++;
    end

    // Settle the tuner towards the gain code and quantize
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      code = $isunknown(tuner_gain[8*b+:8]) ? code_seen[b] : int'(tuner_gain[8*b+:8]);
      code_seen[b] = code;
      gain_db[b] += alpha * (code_db(code) - gain_db[b]);
      level = $signed(word[16*(b%4)+:16]) * (10.0 ** (gain_db[b] / 20.0));
      value = int'(level);
      if (value > 2047) begin
        value = 2047;
        clip_count[b]++;
      end else if (value < -2048) begin
        value = -2048;
        clip_count[b]++;
      end
      adc_data[12*b+:12] <= value[11:0];
    end
  end

endmodule
