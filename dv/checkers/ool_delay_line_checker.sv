// Delay line checker

module ool_delay_line_checker #(
    parameter int Latency = 3
) (
    input logic       clk,
    input logic       rst,
    input logic       s_wr_valid,
    input logic [1:0] s_wr_branch,
    input logic [2:0] s_wr_slot,
    input logic       s_rd_valid,
    input logic [1:0] s_rd_branch,
    input logic [2:0] s_rd_slot,
    input logic       m_rd_valid,
    input logic       m_rd_erase,
    input logic       corrected,
    input logic       uncorrectable
);

  // The writer and the reader never meet on one branch and slot
  a_no_slot_collision :
  assert property (@(posedge clk) disable iff (rst)
      !(s_wr_valid && s_rd_valid && s_wr_branch == s_rd_branch && s_wr_slot == s_rd_slot))
  else
    $error(
        "read and write of branch %0d slot %0d in one cycle",
        $sampled(
            s_rd_branch
        ),
        $sampled(
            s_rd_slot
        )
    );

  // Read data return after a fixed latency
  logic [Latency-1:0] read_pipe;

  always_ff @(posedge clk) begin
    if (rst) read_pipe <= '0;
    else read_pipe <= {read_pipe[Latency-2:0], s_rd_valid};
  end

  a_read_latency :
  assert property (@(posedge clk) disable iff (rst) m_rd_valid == read_pipe[Latency-1])
  else $error("read data out of step with the requests");

  a_flags_with_data :
  assert property (@(posedge clk) disable iff (rst) (corrected || uncorrectable) |-> m_rd_valid)
  else $error("error flag without read data");

  a_flags_exclusive :
  assert property (@(posedge clk) disable iff (rst) !(corrected && uncorrectable))
  else $error("corrected and uncorrectable together");

  a_erase_follows :
  assert property (@(posedge clk) disable iff (rst) m_rd_erase == uncorrectable)
  else $error("erase differs from uncorrectable");

endmodule

bind ool_delay_line ool_delay_line_checker #(
    .Latency(DL_READ_LATENCY)
) u_checker (
    .clk          (clk),
    .rst          (rst),
    .s_wr_valid   (s_wr_valid),
    .s_wr_branch  (s_wr_branch),
    .s_wr_slot    (s_wr_slot),
    .s_rd_valid   (s_rd_valid),
    .s_rd_branch  (s_rd_branch),
    .s_rd_slot    (s_rd_slot),
    .m_rd_valid   (m_rd_valid),
    .m_rd_erase   (m_rd_erase),
    .corrected    (corrected),
    .uncorrectable(uncorrectable)
);
