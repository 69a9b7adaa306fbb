// APB4 protocol checker

module ool_apb_checker (
    input logic        clk,
    input logic        rst,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [15:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [ 3:0] s_apb_pstrb,
    input logic        s_apb_pready,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pslverr
);

  logic setup_phase;
  logic access_phase;
  logic completes;

  assign setup_phase  = s_apb_psel && !s_apb_penable;
  assign access_phase = s_apb_psel && s_apb_penable;
  assign completes    = access_phase && s_apb_pready;

  // Master side: PENABLE only inside a selected transfer
  m_enable_needs_select :
  assert property (@(posedge clk) s_apb_penable |-> s_apb_psel)
  else $error("APB master: PENABLE without PSEL");

  // Master side: every setup cycle is followed by an access cycle
  m_setup_then_access :
  assert property (@(posedge clk) setup_phase |=> access_phase)
  else $error("APB master: setup phase not followed by the access phase");

  // Master side: the access phase starts only after a setup cycle
  m_access_after_setup :
  assert property (@(posedge clk) $rose(s_apb_penable) |-> $past(setup_phase))
  else $error("APB master: PENABLE rose without a setup cycle");

  // Master side: the request is held from setup until PREADY
  m_request_stable :
  assert property (@(posedge clk) s_apb_psel && !completes |=> s_apb_psel && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ))
  else $error("APB master: request changed or dropped before PREADY");

  // Master side: PENABLE falls after the completing cycle
  m_enable_falls :
  assert property (@(posedge clk) completes |=> !s_apb_penable)
  else $error("APB master: PENABLE still high after the transfer completed");

  // Master side: no strobes on a read
  m_read_strobes :
  assert property (@(posedge clk) s_apb_psel && !s_apb_pwrite |-> s_apb_pstrb == 4'd0)
  else $error("APB master: PSTRB set on a read");

  // Slave side: PREADY stays low while the core is in reset
  s_no_ready_in_reset :
  assert property (@(posedge clk) rst |-> !s_apb_pready)
  else $error("APB slave: PREADY high during reset");

  // Slave side: one wait state, counted from a setup cycle seen out of reset
  s_first_access_waits :
  assert property (@(posedge clk) disable iff (rst) access_phase && $past(
      setup_phase
  ) && $past(
      !rst
  ) |-> !s_apb_pready)
  else $error("APB slave: PREADY high in the first access cycle");

  s_second_access_ready :
  assert property (@(posedge clk) disable iff (rst) access_phase && $past(
      access_phase && !s_apb_pready
  ) && $past(
      setup_phase, 2
  ) && $past(
      !rst, 2
  ) |-> s_apb_pready)
  else $error("APB slave: PREADY low in the second access cycle");

  // Slave side: response known whenever it is sampled
  s_response_known :
  assert property (@(posedge clk) disable iff (rst) completes |-> !$isunknown(
      s_apb_pslverr
  ) && (s_apb_pwrite || !$isunknown(
      s_apb_prdata
  )))
  else $error("APB slave: unknown PSLVERR or PRDATA in the completing cycle");

  s_ready_known :
  assert property (@(posedge clk) disable iff (rst) s_apb_psel |-> !$isunknown(s_apb_pready))
  else $error("APB slave: unknown PREADY during a transfer");

  // Coverage of response kinds
  c_read_ok :
  cover property (@(posedge clk) completes && !s_apb_pwrite && !s_apb_pslverr);
  c_write_ok :
  cover property (@(posedge clk) completes && s_apb_pwrite && !s_apb_pslverr);
  c_read_error :
  cover property (@(posedge clk) completes && !s_apb_pwrite && s_apb_pslverr);
  c_write_error :
  cover property (@(posedge clk) completes && s_apb_pwrite && s_apb_pslverr);
  c_back_to_back :
  cover property (@(posedge clk) completes ##1 setup_phase);

endmodule

bind ool_host ool_apb_checker u_apb_checker (
    .clk          (clk),
    .rst          (rst),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_pready (s_apb_pready),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pslverr(s_apb_pslverr)
);
