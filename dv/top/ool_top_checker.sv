// Port rules of the top level

module ool_top_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic [31:0] s_apb_prdata,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic        m_axis_tlast,
    input logic [17:0] m_axis_tuser,
    input logic        casc_tx_valid,
    input logic        irq
);

  // Skip the first cycles, where the reset synchronizer may not have seen rst_n yet
  logic [2:0] settle = '0;
  always @(posedge clk) if (settle != 3'd7) settle <= settle + 3'd1;

  // Quiet ports while the core is in reset
  assert_pready_in_reset :
  assert property (@(posedge clk) settle == 3'd7 && !rst_n |=> !s_apb_pready)
  else ool_tb_pkg::tb_error("PREADY high while the core is in reset");

  assert_tvalid_in_reset :
  assert property (@(posedge clk) settle == 3'd7 && !rst_n |=> !m_axis_tvalid)
  else ool_tb_pkg::tb_error("TVALID high while the core is in reset");

  assert_pready_after_reset :
  assert property (@(posedge clk) !rst_n ##1 rst_n |=> !s_apb_pready)
  else ool_tb_pkg::tb_error("PREADY high in the first cycle after the core reset");

  // Output stream handshake
  assert_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else ool_tb_pkg::tb_error("TVALID dropped before TREADY");

  assert_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid && !m_axis_tready |=>
                   $stable(m_axis_tdata) && $stable(m_axis_tlast) && $stable(m_axis_tuser))
  else ool_tb_pkg::tb_error("TDATA, TLAST or TUSER changed while stalled");

  assert_known_tvalid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_axis_tvalid))
  else ool_tb_pkg::tb_error("unknown TVALID");

  assert_known_pready :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_apb_pready))
  else ool_tb_pkg::tb_error("unknown PREADY");

  assert_known_irq :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else ool_tb_pkg::tb_error("unknown irq");

  assert_known_casc_tx :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(casc_tx_valid))
  else ool_tb_pkg::tb_error("unknown casc_tx_valid");

  assert_known_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid |-> !$isunknown({m_axis_tdata, m_axis_tlast, m_axis_tuser}))
  else ool_tb_pkg::tb_error("unknown payload on a valid beat");

  assert_known_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_apb_psel && s_apb_penable && s_apb_pready |->
                   !$isunknown({s_apb_prdata, s_apb_pslverr}))
  else ool_tb_pkg::tb_error("unknown read data or PSLVERR");

  // The master never transmits
  assert_cascade_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !casc_tx_valid)
  else ool_tb_pkg::tb_error("casc_tx_valid high");

endmodule

bind ool_top ool_top_checker top_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .s_apb_prdata(s_apb_prdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tlast(m_axis_tlast),
    .m_axis_tuser(m_axis_tuser),
    .casc_tx_valid(casc_tx_valid),
    .irq(irq)
);
