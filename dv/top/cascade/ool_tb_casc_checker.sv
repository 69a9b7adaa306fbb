// Port rules of one chip of the cascade

module ool_tb_casc_checker #(
    parameter bit SLAVE = 0
) (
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

  string name = SLAVE ? "slave" : "master";

  // Skip the first cycles, where the reset synchronizer may not have seen rst_n yet
  logic [2:0] settle = '0;
  always @(posedge clk) if (settle != 3'd7) settle <= settle + 3'd1;

  // Quiet ports while the core is in reset
  assert_pready_in_reset :
  assert property (@(posedge clk) settle == 3'd7 && !rst_n |=> !s_apb_pready)
  else ool_tb_pkg::tb_error($sformatf("%s: PREADY high while the core is in reset", name));

  assert_tvalid_in_reset :
  assert property (@(posedge clk) settle == 3'd7 && !rst_n |=> !m_axis_tvalid)
  else ool_tb_pkg::tb_error($sformatf("%s: TVALID high while the core is in reset", name));

  assert_pready_after_reset :
  assert property (@(posedge clk) !rst_n ##1 rst_n |=> !s_apb_pready)
  else ool_tb_pkg::tb_error($sformatf("%s: PREADY high in the first cycle after reset", name));

  // Output stream handshake
  assert_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else ool_tb_pkg::tb_error($sformatf("%s: TVALID dropped before TREADY", name));

  assert_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid && !m_axis_tready |=>
                   $stable(m_axis_tdata) && $stable(m_axis_tlast) && $stable(m_axis_tuser))
  else ool_tb_pkg::tb_error($sformatf("%s: TDATA, TLAST or TUSER changed while stalled", name));

  assert_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({m_axis_tvalid, s_apb_pready, irq, casc_tx_valid}))
  else ool_tb_pkg::tb_error($sformatf("%s: unknown TVALID, PREADY, irq or casc_tx_valid", name));

  assert_known_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid |-> !$isunknown({m_axis_tdata, m_axis_tlast, m_axis_tuser}))
  else ool_tb_pkg::tb_error($sformatf("%s: unknown payload on a valid beat", name));

  assert_known_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_apb_psel && s_apb_penable && s_apb_pready |->
                   !$isunknown({s_apb_prdata, s_apb_pslverr}))
  else ool_tb_pkg::tb_error($sformatf("%s: unknown read data or PSLVERR", name));

  // A master never transmits, and a slave sends no cells
  if (SLAVE) begin : g_slave
    assert_no_cells :
    assert property (@(posedge clk) disable iff (!rst_n) !m_axis_tvalid)
    else ool_tb_pkg::tb_error("slave: TVALID high, a slave sends no cells");
  end else begin : g_master
    assert_cascade_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !casc_tx_valid)
    else ool_tb_pkg::tb_error("master: casc_tx_valid high");
  end

endmodule
