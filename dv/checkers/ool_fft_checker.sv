// FFT checker

module ool_fft_checker #(
    parameter int FFT_LOG2_MAX = 13
) (
    input logic        clk,
    input logic        rst,
    input logic        s_fwd_valid,
    input logic        s_fwd_ready,
    input logic        s_fwd_first,
    input logic        s_fwd_last,
    input logic [ 3:0] s_fwd_log2n,
    input logic [18:0] s_fwd_tag,
    input logic        s_inv_valid,
    input logic        s_inv_ready,
    input logic        s_inv_first,
    input logic        s_inv_last,
    input logic [ 3:0] s_inv_log2n,
    input logic [18:0] s_inv_tag,
    input logic        m_valid,
    input logic        m_first,
    input logic        m_last,
    input logic [18:0] m_tag,
    input logic [ 3:0] m_log2n
);

  // A transform's first point leaves within this many cycles of its last input
  localparam int LatencyMax = (1 << FFT_LOG2_MAX) + 256;

  // The engine describes the transforms in flight in this many slots
  localparam int Slots = 8;

  logic fwd_fire;
  logic inv_fire;
  logic fwd_busy;
  logic inv_busy;
  logic out_busy;
  logic [3:0] fwd_log2n;
  logic [3:0] inv_log2n;
  int fwd_count;
  int inv_count;
  int out_count;

  typedef struct {
    logic [18:0] tag;
    logic [3:0]  log2n;
    longint      end_cycle;
  } transform_t;

  transform_t pending[$];
  longint cycle;

  assign fwd_fire = s_fwd_valid && s_fwd_ready;
  assign inv_fire = s_inv_valid && s_inv_ready;

  // Track transforms at the ports
  always_ff @(posedge clk) begin
    if (rst) begin
      fwd_busy  <= 1'b0;
      inv_busy  <= 1'b0;
      out_busy  <= 1'b0;
      fwd_count <= 0;
      inv_count <= 0;
      out_count <= 0;
      pending.delete();
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (fwd_fire) begin
        fwd_busy  <= !s_fwd_last;
        fwd_count <= s_fwd_last ? 0 : fwd_count + 1;
        if (s_fwd_first) begin
          pending.push_back('{s_fwd_tag, s_fwd_log2n, -1});
          fwd_log2n <= s_fwd_log2n;
        end
        if (s_fwd_last) pending[pending.size()-1].end_cycle = cycle;
      end
      if (inv_fire) begin
        inv_busy  <= !s_inv_last;
        inv_count <= s_inv_last ? 0 : inv_count + 1;
        if (s_inv_first) begin
          pending.push_back('{s_inv_tag, s_inv_log2n, -1});
          inv_log2n <= s_inv_log2n;
        end
        if (s_inv_last) pending[pending.size()-1].end_cycle = cycle;
      end
      a_slots :
      assert (pending.size() <= Slots)
      else $error("%0d transforms in flight", pending.size());
      if (m_valid) begin
        out_busy  <= !m_last;
        out_count <= m_last ? 0 : out_count + 1;
        if (m_first) begin
          a_output_expected :
          assert (pending.size() > 0)
          else $error("transform with tag %0h came out but none was accepted", m_tag);
          if (pending.size() > 0) begin
            a_output_order :
            assert (m_tag == pending[0].tag && m_log2n == pending[0].log2n)
            else $error("tag %0h came out, %0h was next", m_tag, pending[0].tag);
          end
        end
        if (m_last && pending.size() > 0) void'(pending.pop_front());
      end
      if (pending.size() > 0 && pending[0].end_cycle >= 0 && !out_busy && !(m_valid && m_first))
        begin
        a_output_progress :
        assert (cycle - pending[0].end_cycle < LatencyMax)
        else
          $error("tag %0h has not come out %0d cycles after its input", pending[0].tag, LatencyMax);
      end
    end
  end

  // Inputs
  a_fwd_first_at_start :
  assert property (@(posedge clk) disable iff (rst) fwd_fire |-> (s_fwd_first == !fwd_busy));
  a_inv_first_at_start :
  assert property (@(posedge clk) disable iff (rst) inv_fire |-> (s_inv_first == !inv_busy));
  a_fwd_last_at_end :
  assert property (@(posedge clk) disable iff (rst)
      fwd_fire |-> s_fwd_last == (fwd_count == (1 << (fwd_busy ? fwd_log2n : s_fwd_log2n)) - 1));
  a_inv_last_at_end :
  assert property (@(posedge clk) disable iff (rst)
      inv_fire |-> s_inv_last == (inv_count == (1 << (inv_busy ? inv_log2n : s_inv_log2n)) - 1));
  a_fwd_contiguous :
  assert property (@(posedge clk) disable iff (rst)
      fwd_fire && !s_fwd_last |=> s_fwd_valid && s_fwd_ready);
  a_inv_contiguous :
  assert property (@(posedge clk) disable iff (rst)
      inv_fire && !s_inv_last |=> s_inv_valid && s_inv_ready);
  a_one_grant :
  assert property (@(posedge clk) !(s_fwd_ready && s_inv_ready));
  a_no_ready_in_reset :
  assert property (@(posedge clk) rst |-> !s_fwd_ready && !s_inv_ready);
  a_fwd_log2n :
  assert property (@(posedge clk) disable iff (rst)
      fwd_fire && s_fwd_first |-> int'(s_fwd_log2n) == 11 || int'(s_fwd_log2n) == FFT_LOG2_MAX);
  a_inv_log2n :
  assert property (@(posedge clk) disable iff (rst)
      inv_fire && s_inv_first |-> int'(s_inv_log2n) == 11 || int'(s_inv_log2n) == FFT_LOG2_MAX);

  // Forward wins when both wait between transforms
  a_forward_priority :
  assert property (@(posedge clk) disable iff (rst)
      !fwd_busy && !inv_busy && s_fwd_valid && !s_fwd_ready && s_inv_valid && !s_inv_ready
      |=> !s_inv_ready);
  a_forward_after_inverse :
  assert property (@(posedge clk) disable iff (rst)
      inv_fire && s_inv_last && s_fwd_valid && !s_fwd_ready |=> !s_inv_ready);

  // Output
  a_output_contiguous :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_last |=> m_valid && !m_first);
  a_output_first :
  assert property (@(posedge clk) disable iff (rst) m_valid && !out_busy |-> m_first);
  a_output_count :
  assert property (@(posedge clk) disable iff (rst)
      m_valid |-> m_last == (out_count == (1 << m_log2n) - 1));
  a_output_framed :
  assert property (@(posedge clk) disable iff (rst) (m_first || m_last) |-> m_valid);

endmodule

bind ool_fft ool_fft_checker #(
    .FFT_LOG2_MAX(FFT_LOG2_MAX)
) u_checker (
    .clk        (clk),
    .rst        (rst),
    .s_fwd_valid(s_fwd_valid),
    .s_fwd_ready(s_fwd_ready),
    .s_fwd_first(s_fwd_first),
    .s_fwd_last (s_fwd_last),
    .s_fwd_log2n(s_fwd_log2n),
    .s_fwd_tag  (s_fwd_tag),
    .s_inv_valid(s_inv_valid),
    .s_inv_ready(s_inv_ready),
    .s_inv_first(s_inv_first),
    .s_inv_last (s_inv_last),
    .s_inv_log2n(s_inv_log2n),
    .s_inv_tag  (s_inv_tag),
    .m_valid    (m_valid),
    .m_first    (m_first),
    .m_last     (m_last),
    .m_tag      (m_tag),
    .m_log2n    (m_log2n)
);
