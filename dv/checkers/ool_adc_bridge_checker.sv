// ADC bridge checker

module ool_adc_bridge_checker #(
    parameter int CAPCFG_W = 58,
    parameter int STATUS_W = 232
) (
    input logic                adc_clk,
    input logic                adc_rst,
    input logic                clk,
    input logic                rst,
    input logic                cfg_req_reg,
    input logic                cfg_ack_at_core,
    input logic [CAPCFG_W-1:0] cfg_hold_reg,
    input logic                adc_status_req_reg,
    input logic                status_ack_at_adc,
    input logic [STATUS_W-1:0] adc_status_hold_reg,
    input logic                m_valid,
    input logic                cfg_ack,
    input logic                adc_in_reset
);

  // Configuration request holds its word until acknowledged, then drops
  a_cfg_req_hold :
  assert property (@(posedge clk) disable iff (rst) cfg_req_reg && !cfg_ack_at_core |=>
      cfg_req_reg && $stable(
      cfg_hold_reg
  ))
  else $error("configuration request dropped or changed before its acknowledge");
  a_cfg_req_release :
  assert property (@(posedge clk) disable iff (rst) !cfg_req_reg && cfg_ack_at_core |=> !cfg_req_reg)
  else $error("configuration request raised before the acknowledge fell");
  a_cfg_hold_stable :
  assert property (@(posedge clk) disable iff (rst) cfg_ack_at_core |=> $stable(cfg_hold_reg))
  else $error("held configuration changed while the ADC side may sample it");

  // Status request likewise on the ADC side
  a_status_req_hold :
  assert property (@(posedge adc_clk) disable iff (adc_rst) adc_status_req_reg && !status_ack_at_adc
      |=> adc_status_req_reg && $stable(
      adc_status_hold_reg
  ))
  else $error("status request dropped or changed before its acknowledge");

  // Nothing leaves the core side in reset, and samples are paced
  a_no_sample_in_reset :
  assert property (@(posedge clk) rst |=> !m_valid)
  else $error("sample offered in reset");
  a_sample_pacing :
  assert property (@(posedge clk) disable iff (rst) m_valid |=> !m_valid [* 7])
  else $error("samples closer than eight cycles");

  // The configuration is never acknowledged while the ADC domain is in reset
  a_no_ack_in_adc_reset :
  assert property (@(posedge clk) disable iff (rst) adc_in_reset |-> !cfg_ack)
  else $error("cfg_ack high while the ADC domain is in reset");

endmodule

bind ool_adc_bridge ool_adc_bridge_checker #(
    .CAPCFG_W(CAPCFG_W),
    .STATUS_W(STATUS_W)
) u_checker (
    .adc_clk            (adc_clk),
    .adc_rst            (adc_rst),
    .clk                (clk),
    .rst                (rst),
    .cfg_req_reg        (cfg_req_reg),
    .cfg_ack_at_core    (cfg_ack_at_core),
    .cfg_hold_reg       (cfg_hold_reg),
    .adc_status_req_reg (adc_status_req_reg),
    .status_ack_at_adc  (status_ack_at_adc),
    .adc_status_hold_reg(adc_status_hold_reg),
    .m_valid            (m_valid),
    .cfg_ack            (cfg_ack),
    .adc_in_reset       (adc_in_reset)
);
