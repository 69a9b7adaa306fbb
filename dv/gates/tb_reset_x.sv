// Reset of the netlist from unknown state

`timescale 1ns / 1ps

module tb_reset_x;

  localparam int NumBranches = 2;
  localparam int HoldCycles = 64;
  localparam int CheckCycles = 2000;

  // Half periods in ns: 360 MHz, 20.3685 MHz and 60 MHz
  localparam real ClkHalf = 1.389;
  localparam real AdcHalf = 24.548;
  localparam real CascHalf = 8.333;

  logic clk = 0;
  logic adc_clk = 0;
  logic casc_rx_clk = 0;
  logic rst_n = 0;
  logic adc_rst_n = 0;
  logic casc_rx_rst_n = 0;

  logic [NumBranches*12-1:0] adc_data = '0;
  logic [NumBranches*8-1:0] tuner_gain;
  logic [15:0] casc_rx_data = '0;
  logic casc_rx_valid = 0;
  logic casc_tx_clk;
  logic [15:0] casc_tx_data;
  logic casc_tx_valid;
  logic s_apb_psel = 0;
  logic s_apb_penable = 0;
  logic s_apb_pwrite = 0;
  logic [15:0] s_apb_paddr = '0;
  logic [31:0] s_apb_pwdata = '0;
  logic [3:0] s_apb_pstrb = '0;
  logic [2:0] s_apb_pprot = '0;
  logic s_apb_pready;
  logic [31:0] s_apb_prdata;
  logic s_apb_pslverr;
  logic m_axis_tvalid;
  logic m_axis_tready = 1;
  logic [63:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [17:0] m_axis_tuser;
  logic irq;

  int errors = 0;
  int checked = 0;

  always #(ClkHalf) clk = ~clk;
  initial begin
    #0.37;
    forever #(AdcHalf) adc_clk = ~adc_clk;
  end
  initial begin
    #0.71;
    forever #(CascHalf) casc_rx_clk = ~casc_rx_clk;
  end

  ool_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_clk(adc_clk),
      .adc_rst_n(adc_rst_n),
      .adc_data(adc_data),
      .tuner_gain(tuner_gain),
      .casc_rx_clk(casc_rx_clk),
      .casc_rx_rst_n(casc_rx_rst_n),
      .casc_rx_data(casc_rx_data),
      .casc_rx_valid(casc_rx_valid),
      .casc_tx_clk(casc_tx_clk),
      .casc_tx_data(casc_tx_data),
      .casc_tx_valid(casc_tx_valid),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .irq(irq)
  );

  // Check one output, naming it on its first unknown value only
  task automatic check_known(string name, logic [63:0] value, int width, ref bit reported);
    logic [63:0] mask = (64'd1 << width) - 64'd1;
    if ($isunknown(value & mask) && !reported) begin
      $error("reset_x: %s is %b at %0t, after the reset", name, value & mask, $realtime);
      reported = 1;
      errors++;
    end
  endtask

  bit bad_pready, bad_pslverr, bad_tvalid, bad_irq, bad_casc_valid, bad_casc_clk, bad_gain;
  bit bad_beat;

  // Check the control outputs in every core cycle after the release
  task automatic check_outputs();
    check_known("s_apb_pready", 64'(s_apb_pready), 1, bad_pready);
    check_known("s_apb_pslverr", 64'(s_apb_pslverr), 1, bad_pslverr);
    check_known("m_axis_tvalid", 64'(m_axis_tvalid), 1, bad_tvalid);
    check_known("irq", 64'(irq), 1, bad_irq);
    check_known("casc_tx_valid", 64'(casc_tx_valid), 1, bad_casc_valid);
    check_known("casc_tx_clk", 64'(casc_tx_clk), 1, bad_casc_clk);
    check_known("tuner_gain", 64'(tuner_gain), NumBranches * 8, bad_gain);
    if (m_axis_tvalid === 1'b1)
      check_known("m_axis_tlast", 64'(m_axis_tlast), 1, bad_beat);
    checked++;
  endtask

  initial begin
    $display("reset_x: netlist from unknown state, %0d branches", NumBranches);

    // Hold every reset, then release the domains in the order firmware sees
    repeat (HoldCycles) @(posedge adc_clk);
    @(posedge adc_clk) adc_rst_n <= 1;
    @(posedge casc_rx_clk) casc_rx_rst_n <= 1;
    repeat (4) @(posedge adc_clk);
    @(posedge clk) rst_n <= 1;
    $display("reset_x: resets released at %0t", $realtime);

    // Outputs must be known from the first cycle after the release
    repeat (CheckCycles) begin
      @(posedge clk);
      #0.1;
      check_outputs();
    end

    // Tuner gain lives in the ADC domain
    repeat (16) begin
      @(posedge adc_clk);
      #0.1;
      check_known("tuner_gain", 64'(tuner_gain), NumBranches * 8, bad_gain);
    end

    $display("reset_x: %0d core cycles checked, %0d outputs unknown", checked, errors);
    if (errors == 0) $display("PASS reset_x");
    else $display("FAIL reset_x");
    $finish;
  end

endmodule
