// Cascade symbol period

module ool_casc_period (
    input  wire        clk,
    input  wire        rst,
    // First routed transform of each symbol
    input  wire        routed_valid,
    input  wire [15:0] routed_symbol,
    // Clk cycles between consecutive symbols, 0 until measured
    output wire [23:0] period
);

  localparam integer TIME_W = 24;
  localparam [TIME_W-1:0] TIME_MAX = {TIME_W{1'b1}};

  reg [TIME_W-1:0] since_symbol_reg;
  reg [TIME_W-1:0] period_reg;
  reg seen_reg;
  reg [15:0] last_symbol_reg;

  wire new_symbol = routed_valid && (!seen_reg || (routed_symbol != last_symbol_reg));
  wire consecutive = seen_reg && (routed_symbol == last_symbol_reg + 1'b1);

  // Measure only between consecutive indices, so a relock gap is never taken as a period
  always @(posedge clk) begin
    if (rst) begin
      since_symbol_reg <= {TIME_W{1'b0}};
      period_reg       <= {TIME_W{1'b0}};
      seen_reg         <= 1'b0;
      last_symbol_reg  <= 16'd0;
    end else begin
      if (new_symbol) begin
        since_symbol_reg <= {{(TIME_W - 1) {1'b0}}, 1'b1};
        seen_reg         <= 1'b1;
        last_symbol_reg  <= routed_symbol;
        if (consecutive && since_symbol_reg != TIME_MAX) begin
          period_reg <= since_symbol_reg;
        end
      end else if (since_symbol_reg != TIME_MAX) begin
        since_symbol_reg <= since_symbol_reg + 1'b1;
      end
    end
  end

  assign period = period_reg;

endmodule
