// Cascade combine-pass gate

module ool_casc_gate (
    input  wire        clk,
    input  wire        rst,
    input  wire        slave,
    input  wire        casc_en,
    input  wire [23:0] casc_deadline,
    // Pass request from the supervisor
    input  wire        s_pass_valid,
    output wire        s_pass_ready,
    input  wire [15:0] s_pass_symbol,
    input  wire        s_pass_drain,
    // Pass request to the channel estimator
    output wire        m_pass_valid,
    input  wire        m_pass_ready,
    output wire [15:0] m_pass_symbol,
    output wire        m_pass_drain,
    output wire        m_pass_held,
    input  wire        m_pass_preparing,
    // Cascade receiver
    output wire [15:0] casc_query_symbol,
    output wire        casc_window,
    input  wire        casc_have,
    output wire        casc_release,
    output wire        casc_release_accept,
    output wire        casc_accepted
);

  localparam integer TIMER_W = 24;
  localparam [TIMER_W-1:0] TIMER_MAX = {TIMER_W{1'b1}};

  wire gated;
  wire handshake;
  wire due;

  reg offer_reg;
  reg late_reg;
  reg [TIMER_W-1:0] elapsed_reg;

  assign gated = !slave && casc_en;

  // Compare one cycle ahead, so the offer rises exactly casc_deadline cycles after the request
  assign due = ({1'b0, elapsed_reg} + 1'b1) >= {1'b0, casc_deadline};

  assign handshake = gated && offer_reg && s_pass_valid && m_pass_ready;

  // Hold the request until its cascade symbol is complete or the deadline passes.
  // The estimator can run the held pass's estimate-first run meanwhile, and the
  // deadline counts from the end of that run, because the slave's symbol is
  // delayed by its own estimate-first run of the same pass.
  always @(posedge clk) begin
    if (rst) begin
      offer_reg   <= 1'b0;
      late_reg    <= 1'b0;
      elapsed_reg <= {TIMER_W{1'b0}};
    end else if (!gated || !s_pass_valid || handshake) begin
      offer_reg   <= 1'b0;
      late_reg    <= 1'b0;
      elapsed_reg <= {TIMER_W{1'b0}};
    end else if (!offer_reg) begin
      if (m_pass_preparing) begin
        elapsed_reg <= {TIMER_W{1'b0}};
      end else if (elapsed_reg != TIMER_MAX) begin
        elapsed_reg <= elapsed_reg + 1'b1;
      end
      if (s_pass_drain || casc_have) begin
        offer_reg <= 1'b1;
      end else if (due && !m_pass_preparing) begin
        offer_reg <= 1'b1;
        late_reg  <= 1'b1;
      end
    end
  end

  // Pass through at once unless gated
  assign m_pass_valid = gated ? (offer_reg && s_pass_valid) : s_pass_valid;
  assign s_pass_ready = gated ? (offer_reg && m_pass_ready) : m_pass_ready;
  assign m_pass_symbol = s_pass_symbol;
  assign m_pass_drain = s_pass_drain;
  assign m_pass_held = gated && s_pass_valid && !offer_reg && !s_pass_drain;

  // A symbol that completes after the deadline is late even if the estimator was busy
  assign casc_query_symbol = s_pass_symbol;
  assign casc_window = gated && s_pass_valid && !s_pass_drain && !late_reg;
  assign casc_release = handshake;
  assign casc_release_accept = casc_have && !late_reg;
  assign casc_accepted = handshake && casc_have && !late_reg;

endmodule
