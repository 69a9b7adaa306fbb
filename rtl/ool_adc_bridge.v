// ADC to core crossing

module ool_adc_bridge #(
    parameter integer NUM_BRANCHES = 4
) (
    adc_clk,
    adc_rst,
    adc_samples,
    adc_blank,
    adc_cfg,
    adc_status,
    clk,
    rst,
    cfg,
    cfg_ack,
    status,
    break_timeout,
    m_valid,
    m_samples,
    m_blank,
    m_first,
    sample_break,
    fifo_overflow,
    adc_in_reset
);

  `include "ool_defs.vh"

  localparam integer NB = NUM_BRANCHES;

  // ADC domain
  input wire adc_clk;
  input wire adc_rst;
  input wire [NB*SAMPLE_W-1:0] adc_samples;
  input wire [NB-1:0] adc_blank;
  output wire [CAPCFG_W-1:0] adc_cfg;
  input wire [NB*CAPSTAT_W-1:0] adc_status;

  // Core domain
  input wire clk;
  input wire rst;
  input wire [CAPCFG_W-1:0] cfg;
  output wire cfg_ack;
  output wire [NB*CAPSTAT_W-1:0] status;
  input wire [23:0] break_timeout;
  output wire m_valid;
  output wire [NB*ADC_W-1:0] m_samples;
  output wire [NB-1:0] m_blank;
  output wire m_first;
  output wire sample_break;
  output wire fifo_overflow;
  output wire adc_in_reset;

  localparam integer WORD_W = NB * SAMPLE_W + NB + 1;
  localparam integer FIFO_LOG2 = 4;
  localparam integer STATUS_W = NB * CAPSTAT_W;
  localparam integer PACE = 8;
  localparam integer PACE_W = 3;
  localparam integer TIMEOUT_W = 24;

  // Reset values of the capture configuration, as the host's registers
  localparam [11:0] RESET_TARGET = 12'd360;
  localparam [11:0] RESET_LOSS = 12'd16;
  localparam [3:0] RESET_DEADBAND = 4'd4;
  localparam [3:0] RESET_MULT = 4'd6;
  localparam [15:0] RESET_PERIOD = 16'd4500;
  localparam [3:0] RESET_LEARN = 4'd3;
  localparam [CAPCFG_W-1:0] CAPCFG_RESET = {
    RESET_LEARN,
    4'hF,
    RESET_PERIOD,
    1'b0,
    1'b1,
    RESET_MULT,
    RESET_DEADBAND,
    RESET_LOSS,
    RESET_TARGET
  };

  // ---------------------------------------------------------------------
  // Sample FIFO, ADC side
  // ---------------------------------------------------------------------

  wire fifo_s_ready;

  wire fifo_s_full;
  reg adc_first_reg;
  reg adc_overflow_toggle_reg;
  wire adc_write = !adc_rst;

  // Only a full FIFO counts, not one closed by a reset of either side
  wire adc_full = adc_write && fifo_s_full;

  // Tag the first word after an ADC reset
  always @(posedge adc_clk) begin
    if (adc_rst) begin
      adc_first_reg           <= 1'b1;
      adc_overflow_toggle_reg <= 1'b0;
    end else begin
      if (adc_write && fifo_s_ready) begin
        adc_first_reg <= 1'b0;
      end
      if (adc_full) begin
        adc_overflow_toggle_reg <= !adc_overflow_toggle_reg;
      end
    end
  end

  wire fifo_m_valid;
  wire fifo_m_ready;
  wire [WORD_W-1:0] fifo_m_data;

  ool_async_fifo #(
      .WIDTH     (WORD_W),
      .DEPTH_LOG2(FIFO_LOG2)
  ) u_sample_fifo (
      .s_clk  (adc_clk),
      .s_rst  (adc_rst),
      .s_valid(adc_write),
      .s_ready(fifo_s_ready),
      .s_full (fifo_s_full),
      .s_data ({adc_first_reg, adc_blank, adc_samples}),
      .m_clk  (clk),
      .m_rst  (rst),
      .m_valid(fifo_m_valid),
      .m_ready(fifo_m_ready),
      .m_data (fifo_m_data)
  );

  // ---------------------------------------------------------------------
  // Sample FIFO, core side: one word at most every PACE cycles
  // ---------------------------------------------------------------------

  reg [PACE_W-1:0] pace_reg;
  reg m_valid_reg;
  reg [NB*ADC_W-1:0] m_samples_reg;
  reg [NB-1:0] m_blank_reg;
  reg m_first_reg;

  assign fifo_m_ready = fifo_m_valid && (pace_reg == {PACE_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      pace_reg    <= {PACE_W{1'b0}};
      m_valid_reg <= 1'b0;
      m_first_reg <= 1'b0;
    end else begin
      m_valid_reg <= fifo_m_ready;
      m_first_reg <= fifo_m_ready && fifo_m_data[WORD_W-1];
      if (fifo_m_ready) begin
        pace_reg <= PACE[PACE_W-1:0] - 1'b1;
      end else if (pace_reg != {PACE_W{1'b0}}) begin
        pace_reg <= pace_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fifo_m_ready) begin
      m_samples_reg <= fifo_m_data[NB*SAMPLE_W-1:0];
      m_blank_reg   <= fifo_m_data[NB*SAMPLE_W+:NB];
    end
  end

  assign m_valid   = m_valid_reg;
  assign m_samples = m_samples_reg;
  assign m_blank   = m_blank_reg;
  assign m_first   = m_first_reg;

  // ---------------------------------------------------------------------
  // Break detection in the core
  // ---------------------------------------------------------------------

  wire adc_rst_at_core;
  wire overflow_toggle_at_core;
  reg adc_rst_seen_reg;
  reg overflow_toggle_seen_reg;
  reg [TIMEOUT_W-1:0] starve_reg;
  reg starved_reg;
  reg tag_wait_reg;
  reg sample_break_reg;
  reg fifo_overflow_reg;

  ool_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_adc_rst_sync (
      .clk(clk),
      .rst(rst),
      .d  (adc_rst),
      .q  (adc_rst_at_core)
  );

  ool_sync2 #(
      .WIDTH(1)
  ) u_overflow_sync (
      .clk(clk),
      .rst(rst),
      .d  (adc_overflow_toggle_reg),
      .q  (overflow_toggle_at_core)
  );

  wire starve_hit = !adc_rst_at_core && !starved_reg && (starve_reg == break_timeout);
  wire reset_edge = adc_rst_at_core && !adc_rst_seen_reg;

  // Raise one break per interruption of the stream. A reset opens a break
  // that its tagged first word closes, and a starvation opens one that any
  // word closes, so a reset seen while starved or while waiting for the tag
  // belongs to the break already raised.
  wire break_open = tag_wait_reg || starved_reg;
  wire break_start = !break_open && (reset_edge || m_first_reg || starve_hit);

  always @(posedge clk) begin
    if (rst) begin
      adc_rst_seen_reg         <= 1'b1;
      overflow_toggle_seen_reg <= 1'b0;
      starve_reg               <= {TIMEOUT_W{1'b0}};
      starved_reg              <= 1'b0;
      tag_wait_reg             <= 1'b0;
      sample_break_reg         <= 1'b0;
      fifo_overflow_reg        <= 1'b0;
    end else begin
      adc_rst_seen_reg <= adc_rst_at_core;
      overflow_toggle_seen_reg <= overflow_toggle_at_core;
      fifo_overflow_reg <= overflow_toggle_at_core != overflow_toggle_seen_reg;
      sample_break_reg <= break_start;

      // Wait for the tagged word after a reset seen to start
      if (reset_edge) begin
        tag_wait_reg <= 1'b1;
      end else if (m_first_reg) begin
        tag_wait_reg <= 1'b0;
      end

      // Count core cycles without a sample
      if (fifo_m_ready || adc_rst_at_core) begin
        starve_reg  <= {TIMEOUT_W{1'b0}};
        starved_reg <= 1'b0;
      end else if (starve_hit) begin
        starved_reg <= 1'b1;
      end else if (!starved_reg) begin
        starve_reg <= starve_reg + 1'b1;
      end
    end
  end

  assign sample_break  = sample_break_reg;
  assign fifo_overflow = fifo_overflow_reg;
  assign adc_in_reset  = adc_rst_at_core;

  // ---------------------------------------------------------------------
  // Configuration, core to ADC, four-phase handshake
  // ---------------------------------------------------------------------

  localparam [1:0] CFG_IDLE = 2'd0;
  localparam [1:0] CFG_REQUEST = 2'd1;
  localparam [1:0] CFG_RELEASE = 2'd2;

  reg [1:0] cfg_state_reg;
  reg cfg_req_reg;
  reg [CAPCFG_W-1:0] cfg_hold_reg;
  reg cfg_resend_reg;
  reg cfg_delivered_reg;
  wire cfg_ack_at_core;

  wire cfg_start = (cfg_state_reg == CFG_IDLE) && !adc_rst_at_core &&
      ((cfg != cfg_hold_reg) || cfg_resend_reg || !cfg_delivered_reg);

  // An ADC reset loses the configuration, so it is sent again once the reset ends
  always @(posedge clk) begin
    if (rst) begin
      cfg_state_reg     <= CFG_IDLE;
      cfg_req_reg       <= 1'b0;
      cfg_hold_reg      <= CAPCFG_RESET;
      cfg_resend_reg    <= 1'b0;
      cfg_delivered_reg <= 1'b0;
    end else begin
      if (adc_rst_at_core) begin
        cfg_resend_reg <= 1'b1;
      end else if (cfg_start) begin
        cfg_resend_reg <= 1'b0;
      end
      case (cfg_state_reg)
        CFG_IDLE: begin
          if (cfg_start) begin
            cfg_state_reg     <= CFG_REQUEST;
            cfg_req_reg       <= 1'b1;
            cfg_hold_reg      <= cfg;
            cfg_delivered_reg <= 1'b0;
          end
        end
        CFG_REQUEST: begin
          if (cfg_ack_at_core) begin
            cfg_state_reg <= CFG_RELEASE;
            cfg_req_reg   <= 1'b0;
          end
        end
        default: begin
          if (!cfg_ack_at_core) begin
            cfg_state_reg     <= CFG_IDLE;
            cfg_delivered_reg <= 1'b1;
          end
        end
      endcase
    end
  end

  assign cfg_ack = (cfg_state_reg == CFG_IDLE) && cfg_delivered_reg && !cfg_resend_reg &&
      !adc_rst_at_core && (cfg == cfg_hold_reg);

  // ADC side captures the held word while the request is high
  wire cfg_req_at_adc;
  reg adc_cfg_ack_reg;
  reg [CAPCFG_W-1:0] adc_cfg_reg;

  ool_sync2 #(
      .WIDTH(1)
  ) u_cfg_req_sync (
      .clk(adc_clk),
      .rst(adc_rst),
      .d  (cfg_req_reg),
      .q  (cfg_req_at_adc)
  );

  ool_sync2 #(
      .WIDTH(1)
  ) u_cfg_ack_sync (
      .clk(clk),
      .rst(rst),
      .d  (adc_cfg_ack_reg),
      .q  (cfg_ack_at_core)
  );

  always @(posedge adc_clk) begin
    if (adc_rst) begin
      adc_cfg_ack_reg <= 1'b0;
      adc_cfg_reg     <= CAPCFG_RESET;
    end else begin
      if (cfg_req_at_adc && !adc_cfg_ack_reg) begin
        adc_cfg_reg <= cfg_hold_reg;
      end
      adc_cfg_ack_reg <= cfg_req_at_adc;
    end
  end

  assign adc_cfg = adc_cfg_reg;

  // ---------------------------------------------------------------------
  // Status, ADC to core, four-phase handshake repeated continuously
  // ---------------------------------------------------------------------

  reg adc_status_req_reg;
  reg [STATUS_W-1:0] adc_status_hold_reg;
  wire status_ack_at_adc;
  wire status_req_at_core;
  reg status_ack_reg;
  reg [STATUS_W-1:0] status_reg;

  ool_sync2 #(
      .WIDTH(1)
  ) u_status_ack_sync (
      .clk(adc_clk),
      .rst(adc_rst),
      .d  (status_ack_reg),
      .q  (status_ack_at_adc)
  );

  ool_sync2 #(
      .WIDTH(1)
  ) u_status_req_sync (
      .clk(clk),
      .rst(rst),
      .d  (adc_status_req_reg),
      .q  (status_req_at_core)
  );

  // Load a new snapshot whenever the previous one is acknowledged and released
  always @(posedge adc_clk) begin
    if (adc_rst) begin
      adc_status_req_reg <= 1'b0;
    end else if (!adc_status_req_reg && !status_ack_at_adc) begin
      adc_status_req_reg <= 1'b1;
    end else if (adc_status_req_reg && status_ack_at_adc) begin
      adc_status_req_reg <= 1'b0;
    end
  end

  always @(posedge adc_clk) begin
    if (!adc_status_req_reg && !status_ack_at_adc) begin
      adc_status_hold_reg <= adc_status;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      status_ack_reg <= 1'b0;
      status_reg     <= {STATUS_W{1'b0}};
    end else begin
      if (status_req_at_core && !status_ack_reg) begin
        status_reg <= adc_status_hold_reg;
      end
      status_ack_reg <= status_req_at_core;
    end
  end

  assign status = status_reg;

endmodule
