// Cascade transmit buffer checker

module ool_casc_tx_buffer_checker #(
    parameter int WIDTH = 63,
    parameter int DEPTH_LOG2 = 13
) (
    input logic                clk,
    input logic                rst,
    input logic                s_valid,
    input logic                s_ready,
    input logic [   WIDTH-1:0] s_data,
    input logic                m_valid,
    input logic                m_ready,
    input logic [   WIDTH-1:0] m_data,
    input logic [DEPTH_LOG2:0] level,
    input logic                issue,
    input logic                write_bank,
    input logic                read_bank,
    input logic                write
);

  localparam int Depth = 1 << DEPTH_LOG2;

  // Ports closed in reset
  a_closed_in_reset :
  assert property (@(posedge clk) rst |-> !s_ready && !m_valid)
  else $error("transmit buffer open in reset");

  a_level_bound :
  assert property (@(posedge clk) !rst |-> level <= Depth && s_ready == (level != Depth))
  else $error("level %0d with s_ready %0b", level, s_ready);

  a_level_step :
  assert property (@(posedge clk) !rst |=> rst || level == $past(
      level
  ) + $past(
      s_valid && s_ready
  ) - $past(
      m_valid && m_ready
  ))
  else $error("level moved by more than the transfers");

  a_m_hold :
  assert property (@(posedge clk) !rst && m_valid && !m_ready |=> rst || (m_valid && $stable(
      m_data
  )))
  else $error("head changed before it was taken");

  // A bank is never read and written in one cycle
  a_bank_once :
  assert property (@(posedge clk) disable iff (rst) issue && write |-> read_bank != write_bank)
  else $error("read and write met in bank %0d", $sampled(read_bank));

  // Entries leave in the order they came, each exactly once
  logic [WIDTH-1:0] expected[$];

  always @(posedge clk) begin
    if (rst) begin
      expected.delete();
    end else begin
      if (m_valid && m_ready) begin
        if (expected.size() == 0) $error("transmit buffer read while the model is empty");
        else begin
          if (m_data !== expected[0])
            $error("transmit buffer head %h, expected %h", m_data, expected[0]);
          void'(expected.pop_front());
        end
      end
      if (s_valid && s_ready) expected.push_back(s_data);
    end
  end

  c_full :
  cover property (@(posedge clk) disable iff (rst) level == Depth);

  c_bank_wait :
  cover property (@(posedge clk) disable iff (rst)
      write && level > 0 && !issue && read_bank == write_bank);

endmodule

bind ool_casc_tx_buffer ool_casc_tx_buffer_checker #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_checker (
    .clk       (clk),
    .rst       (rst),
    .s_valid   (s_valid),
    .s_ready   (s_ready),
    .s_data    (s_data),
    .m_valid   (m_valid),
    .m_ready   (m_ready),
    .m_data    (m_data),
    .level     (level),
    .issue     (issue),
    .write_bank(write_bank),
    .read_bank (read_bank),
    .write     (write)
);
