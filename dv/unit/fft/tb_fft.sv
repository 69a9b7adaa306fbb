// FFT unit testbench

`timescale 1ns / 1ps

module tb_fft #(
    parameter int FFT_LOG2_MAX = 13
);

  `include "ool_defs.vh"

  localparam int MaxTransforms = 32;
  localparam int MaxPoints = MaxTransforms * 8192;
  localparam int ResetCycles = 5;
  localparam longint WatchdogCycles = 400_000;

  logic                 clk = 1'b0;
  logic                 rst = 1'b1;

  // Source ports: 0 forward, 1 inverse
  logic                 src_valid  [2];
  logic                 src_first  [2];
  logic                 src_last   [2];
  logic [   FFT_DW-1:0] src_i      [2];
  logic [   FFT_DW-1:0] src_q      [2];
  logic [    EXP_W-1:0] src_exp    [2];
  logic [FFT_TAG_W-1:0] src_tag    [2];
  logic [  LOG2N_W-1:0] src_log2n  [2];
  logic                 src_ready  [2];

  logic                 m_valid;
  logic                 m_first;
  logic                 m_last;
  logic [    BIN_W-1:0] m_bin;
  logic [   FFT_DW-1:0] m_i;
  logic [   FFT_DW-1:0] m_q;
  logic [    EXP_W-1:0] m_exp;
  logic [FFT_TAG_W-1:0] m_tag;
  logic [  LOG2N_W-1:0] m_log2n;

  ool_fft #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_dut (
      .clk        (clk),
      .rst        (rst),
      .s_fwd_valid(src_valid[0]),
      .s_fwd_ready(src_ready[0]),
      .s_fwd_first(src_first[0]),
      .s_fwd_last (src_last[0]),
      .s_fwd_i    (src_i[0]),
      .s_fwd_q    (src_q[0]),
      .s_fwd_exp  (src_exp[0]),
      .s_fwd_tag  (src_tag[0]),
      .s_fwd_log2n(src_log2n[0]),
      .s_inv_valid(src_valid[1]),
      .s_inv_ready(src_ready[1]),
      .s_inv_first(src_first[1]),
      .s_inv_last (src_last[1]),
      .s_inv_i    (src_i[1]),
      .s_inv_q    (src_q[1]),
      .s_inv_exp  (src_exp[1]),
      .s_inv_tag  (src_tag[1]),
      .s_inv_log2n(src_log2n[1]),
      .m_valid    (m_valid),
      .m_first    (m_first),
      .m_last     (m_last),
      .m_bin      (m_bin),
      .m_i        (m_i),
      .m_q        (m_q),
      .m_exp      (m_exp),
      .m_tag      (m_tag),
      .m_log2n    (m_log2n)
  );

  always #1.389 clk = !clk;

  // Schedule from the manifest
  int count;
  int entry_port[MaxTransforms];
  int entry_log2n[MaxTransforms];
  int entry_exp[MaxTransforms];
  int entry_shift[MaxTransforms];
  int entry_gap[MaxTransforms];
  int entry_abort[MaxTransforms];
  real entry_sqnr_min[MaxTransforms];
  real entry_bound[MaxTransforms];
  real entry_bound_rel[MaxTransforms];
  string entry_name[MaxTransforms];
  int entry_offset[MaxTransforms];
  int port_list[2][$];

  logic signed [FFT_DW-1:0] in_i_mem[MaxPoints];
  logic signed [FFT_DW-1:0] in_q_mem[MaxPoints];
  real ref_i_mem[MaxPoints];
  real ref_q_mem[MaxPoints];

  string folder;
  string test_name;
  int errors = 0;
  int checked = 0;
  longint cycle = 0;

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  task automatic load_vectors();
    int fd;
    int status;
    int total;
    int value_i;
    int value_q;
    real ref_i;
    real ref_q;
    string root;
    string command;
    int seed;
    if (!$value$plusargs("root=%s", root)) root = ".";
    if (!$value$plusargs("test=%s", test_name)) test_name = "fft_mixed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    folder = "fft_vectors";
    command = $sformatf(
        "python3 %s/dv/unit/fft/gen_fft_vectors.py --test %s --seed %0d --out %s",
        root,
        test_name,
        seed,
        folder
    );
    $display("generate: %s", command);
    status = $system(command);
    if (status != 0) begin
      $fatal(1, "FAIL %s: vector generator exited with %0d", test_name, status);
    end
    fd = $fopen({folder, "/manifest.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL %s: no manifest", test_name);
    status = $fscanf(fd, "%d", count);
    total  = 0;
    for (int e = 0; e < count; e++) begin
      int tag;
      status = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %f %f %f %s",
          tag,
          entry_port[e],
          entry_log2n[e],
          entry_exp[e],
          entry_shift[e],
          entry_gap[e],
          entry_abort[e],
          entry_sqnr_min[e],
          entry_bound[e],
          entry_bound_rel[e],
          entry_name[e]
      );
      if (status != 11 || tag != e) $fatal(1, "FAIL %s: bad manifest line %0d", test_name, e);
      entry_offset[e] = total;
      port_list[entry_port[e]].push_back(e);
      total += 1 << entry_log2n[e];
    end
    $fclose(fd);
    for (int e = 0; e < count; e++) begin
      int fd_in;
      int fd_ref;
      fd_in  = $fopen($sformatf("%s/in_%0d.txt", folder, e), "r");
      fd_ref = $fopen($sformatf("%s/ref_%0d.txt", folder, e), "r");
      if (fd_in == 0 || fd_ref == 0) $fatal(1, "FAIL %s: missing vectors %0d", test_name, e);
      for (int n = 0; n < (1 << entry_log2n[e]); n++) begin
        status = $fscanf(fd_in, "%d %d", value_i, value_q);
        in_i_mem[entry_offset[e]+n] = $signed(value_i[FFT_DW-1:0]);
        in_q_mem[entry_offset[e]+n] = $signed(value_q[FFT_DW-1:0]);
        status = $fscanf(fd_ref, "%f %f", ref_i, ref_q);
        ref_i_mem[entry_offset[e]+n] = ref_i;
        ref_q_mem[entry_offset[e]+n] = ref_q;
      end
      $fclose(fd_in);
      $fclose(fd_ref);
    end
    $display("loaded %0d transforms, %0d points", count, total);
  endtask

  // Sources: every step is synchronous, so ready is read before its update
  int src_pos[2];
  int src_point[2];
  int src_wait[2];
  bit src_active[2];
  longint src_end_cycle[2];
  bit src_other_waited[2];
  int reset_left = 0;
  bit started = 0;
  int expected_queue[$];
  int aborted = 0;
  bit abort_now;

  function automatic int current_entry(int port);
    return port_list[port][src_pos[port]];
  endfunction

  task automatic drive_point(int port);
    int e;
    int n;
    e = current_entry(port);
    n = src_point[port];
    src_valid[port] <= 1'b1;
    src_first[port] <= (n == 0);
    src_last[port]  <= (n == (1 << entry_log2n[e]) - 1);
    src_i[port]     <= $unsigned(in_i_mem[entry_offset[e]+n]);
    src_q[port]     <= $unsigned(in_q_mem[entry_offset[e]+n]);
    src_exp[port]   <= EXP_W'(unsigned'(entry_exp[e]));
    src_tag[port]   <= FFT_TAG_W'(unsigned'(e));
    src_log2n[port] <= LOG2N_W'(unsigned'(entry_log2n[e]));
  endtask

  task automatic idle_port(int port);
    src_valid[port] <= 1'b0;
    src_first[port] <= 1'b0;
    src_last[port]  <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (started) begin
      cycle <= cycle + 1;

      // Leave reset once its cycles are spent
      if (reset_left > 0) begin
        reset_left <= reset_left - 1;
        if (reset_left == 1) begin
          rst <= 1'b0;
        end
      end

      abort_now = 0;
      for (int port = 0; port < 2; port++) begin
        bit fire;
        bit next_active;
        int e;
        fire = src_valid[port] && src_ready[port];
        next_active = src_active[port];
        if (rst && src_ready[port]) fail($sformatf("port %0d ready during reset", port));

        // Advance on a transfer
        if (fire) begin
          e = current_entry(port);
          if (src_point[port] == 0) begin
            expected_queue.push_back(e);
            if (entry_gap[e] == 0 && src_pos[port] > 0 && !src_other_waited[port]
                && src_end_cycle[port] != cycle - 1) begin
              fail($sformatf(
                   "%s started %0d cycles after the previous transform of its port",
                   entry_name[e],
                   cycle - src_end_cycle[port]
                   ));
            end
            $display("cycle %0d: accepted %s (tag %0d)", cycle, entry_name[e], e);
          end
          src_point[port]++;
          if (src_point[port] == (1 << entry_log2n[e])) begin
            src_end_cycle[port] = cycle;
            src_other_waited[port] = src_valid[1-port] && !src_ready[1-port];
            src_pos[port]++;
            next_active = 0;
            if (src_pos[port] < port_list[port].size())
              src_wait[port] = entry_gap[current_entry(port)];
          end else if (entry_abort[e] == src_point[port]) begin
            // Reset in mid-transform; the interrupted transform is dropped
            $display("cycle %0d: reset after %0d points of %s", cycle, src_point[port],
                     entry_name[e]);
            rst <= 1'b1;
            reset_left <= ResetCycles;
            abort_now = 1;
            aborted++;
            expected_queue.delete();
            src_pos[port]++;
            next_active = 0;
            src_wait[port] = 0;
            src_other_waited[port] = 1;
            if (src_active[1-port] && src_point[1-port] > 0) begin
              fail("the other port was mid-transform at the reset");
            end
          end
        end

        // Start the next transform once its gap has passed
        if (!next_active && src_pos[port] < port_list[port].size()
            && !abort_now && reset_left <= 1) begin
          if (src_wait[port] > 0) begin
            src_wait[port]--;
          end else begin
            next_active = 1;
            src_point[port] = 0;
          end
        end

        src_active[port] = next_active;
        if (next_active) drive_point(port);
        else idle_port(port);
      end
    end
  end

  // Output: collect a transform, then compare it with the reference
  int out_entry = -1;
  int out_points = 0;
  real out_i_mem[8192];
  real out_q_mem[8192];
  bit out_seen[8192];

  task automatic check_transform(int e);
    int  n;
    real signal_power;
    real error_power;
    real worst;
    real sqnr;
    n = 1 << entry_log2n[e];
    signal_power = 0.0;
    error_power = 0.0;
    worst = 0.0;
    for (int k = 0; k < n; k++) begin
      real ref_i;
      real ref_q;
      real err_i;
      real err_q;
      real bound;
      ref_i = ref_i_mem[entry_offset[e]+k];
      ref_q = ref_q_mem[entry_offset[e]+k];
      if (!out_seen[k]) begin
        fail($sformatf("%s: bin %0d missing", entry_name[e], k));
        continue;
      end
      err_i = out_i_mem[k] - ref_i;
      err_q = out_q_mem[k] - ref_q;
      signal_power += ref_i * ref_i + ref_q * ref_q;
      error_power += err_i * err_i + err_q * err_q;
      bound = entry_bound[e] + entry_bound_rel[e] * $sqrt(ref_i * ref_i + ref_q * ref_q);
      if (err_i < 0) err_i = -err_i;
      if (err_q < 0) err_q = -err_q;
      if (err_i > worst) worst = err_i;
      if (err_q > worst) worst = err_q;
      if (err_i > bound || err_q > bound) begin
        fail(
            $sformatf(
            "%s: bin %0d off by (%.2f, %.2f) LSB, bound %.2f", entry_name[e], k, err_i, err_q, bound
            ));
      end
    end
    if (error_power == 0.0) error_power = 1.0e-12;
    sqnr = 10.0 * $log10(signal_power / error_power);
    $display("cycle %0d: checked %s (tag %0d): SQNR %.1f dB, worst error %.2f LSB", cycle,
             entry_name[e], e, sqnr, worst);
    if (sqnr < entry_sqnr_min[e]) begin
      fail($sformatf("%s: SQNR %.1f dB below %.1f dB", entry_name[e], sqnr, entry_sqnr_min[e]));
    end
    checked++;
  endtask

  always @(posedge clk) begin
    if (rst) begin
      out_entry  <= -1;
      out_points <= 0;
    end else if (m_valid) begin
      int e;
      int bin;
      int n;
      e = out_entry;
      if (m_first) begin
        if (out_entry >= 0) fail("first before the previous transform ended");
        if (expected_queue.size() == 0) begin
          fail($sformatf("unexpected transform with tag %0d", m_tag));
          e = -1;
        end else begin
          e = expected_queue.pop_front();
          if (int'(m_tag) != e) fail($sformatf("tag %0d, expected %0d", m_tag, e));
          for (int k = 0; k < 8192; k++) out_seen[k] = 0;
        end
        out_points = 0;
      end
      if (e >= 0) begin
        n   = 1 << entry_log2n[e];
        bin = int'(m_bin);
        if (int'(m_log2n) != entry_log2n[e]) fail($sformatf("log2n %0d", m_log2n));
        if (m_exp != EXP_W'(unsigned'(entry_exp[e] + entry_shift[e])))
          fail($sformatf("exp %0d", m_exp));
        if (bin >= n || out_seen[bin]) fail($sformatf("bin %0d repeated or out of range", bin));
        else begin
          out_seen[bin]  = 1;
          out_i_mem[bin] = real'($signed(m_i));
          out_q_mem[bin] = real'($signed(m_q));
        end
        out_points++;
        if (m_last != (out_points == n)) fail("last on the wrong point");
        if (m_last) begin
          check_transform(e);
          e = -1;
        end
      end
      out_entry <= e;
    end
  end

  // Finish when every transform has come out
  initial begin
    load_vectors();
    for (int port = 0; port < 2; port++) begin
      src_pos[port] = 0;
      src_point[port] = 0;
      src_active[port] = 0;
      src_wait[port] = port_list[port].size() > 0 ? entry_gap[port_list[port][0]] : 0;
      src_end_cycle[port] = -10;
      src_other_waited[port] = 0;
      idle_port(port);
    end
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    started = 1;
    while (checked < count - aborted && cycle < WatchdogCycles) @(posedge clk);
    repeat (10) @(posedge clk);
    if (cycle >= WatchdogCycles) fail($sformatf("watchdog: %0d of %0d checked", checked, count));
    if (checked != count - aborted) fail($sformatf("%0d of %0d checked", checked, count - aborted));
    $display("simulated %0d cycles", cycle);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
