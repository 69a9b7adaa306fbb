// Pipelined reciprocal

module ool_recip (
    clk,
    rst,
    s_valid,
    s_mantissa,
    m_valid,
    m_reciprocal
);

  localparam integer MANT_W = 16;
  localparam integer RECIP_W = 17;
  localparam integer SEED_W = 16;
  localparam integer INDEX_W = 7;
  localparam integer PRODUCT_W = MANT_W + SEED_W;
  localparam integer CORRECTION_W = 17;
  localparam integer BYTE_W = 8;
  localparam integer CORRECTION_HIGH_W = CORRECTION_W - BYTE_W;
  localparam integer LATENCY = 6;

  input wire clk;
  input wire rst;
  input wire s_valid;
  input wire [MANT_W-1:0] s_mantissa;
  output wire m_valid;
  output wire [RECIP_W-1:0] m_reciprocal;

  reg [LATENCY-1:0] valid_reg;
  reg [MANT_W-1:0] mantissa_reg;
  reg [SEED_W-1:0] seed_reg;
  reg [SEED_W-1:0] seed_half_reg;
  reg [MANT_W+BYTE_W-1:0] product_high_reg;
  reg [MANT_W+BYTE_W-1:0] product_low_reg;
  reg [SEED_W-1:0] seed_product_reg;
  reg [PRODUCT_W-1:0] product_reg;
  reg [SEED_W-1:0] seed_correction_reg;
  reg [CORRECTION_W-1:0] correction_reg;
  reg [SEED_W+CORRECTION_HIGH_W-1:0] refine_high_reg;
  reg [SEED_W+BYTE_W-1:0] refine_low_reg;
  reg [RECIP_W-1:0] reciprocal_reg;
  reg [SEED_W-1:0] seed;
  wire [INDEX_W-1:0] index;
  wire [PRODUCT_W:0] correction_full;
  wire [SEED_W+CORRECTION_W-1:0] refined;

  // Valid chain
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], s_valid};
    end
  end

  // Look up the seed, 1/(1 + (index + 0.5)/128) in Q0.16
  assign index = s_mantissa[MANT_W-2-:INDEX_W];

  always @(*) begin
    case (index)
      7'd0: seed = 16'd65281;
      7'd1: seed = 16'd64777;
      7'd2: seed = 16'd64281;
      7'd3: seed = 16'd63792;
      7'd4: seed = 16'd63310;
      7'd5: seed = 16'd62836;
      7'd6: seed = 16'd62369;
      7'd7: seed = 16'd61909;
      7'd8: seed = 16'd61455;
      7'd9: seed = 16'd61008;
      7'd10: seed = 16'd60568;
      7'd11: seed = 16'd60133;
      7'd12: seed = 16'd59705;
      7'd13: seed = 16'd59283;
      7'd14: seed = 16'd58867;
      7'd15: seed = 16'd58457;
      7'd16: seed = 16'd58053;
      7'd17: seed = 16'd57654;
      7'd18: seed = 16'd57260;
      7'd19: seed = 16'd56872;
      7'd20: seed = 16'd56489;
      7'd21: seed = 16'd56111;
      7'd22: seed = 16'd55738;
      7'd23: seed = 16'd55370;
      7'd24: seed = 16'd55007;
      7'd25: seed = 16'd54649;
      7'd26: seed = 16'd54295;
      7'd27: seed = 16'd53946;
      7'd28: seed = 16'd53601;
      7'd29: seed = 16'd53261;
      7'd30: seed = 16'd52925;
      7'd31: seed = 16'd52593;
      7'd32: seed = 16'd52265;
      7'd33: seed = 16'd51942;
      7'd34: seed = 16'd51622;
      7'd35: seed = 16'd51306;
      7'd36: seed = 16'd50995;
      7'd37: seed = 16'd50686;
      7'd38: seed = 16'd50382;
      7'd39: seed = 16'd50081;
      7'd40: seed = 16'd49784;
      7'd41: seed = 16'd49490;
      7'd42: seed = 16'd49200;
      7'd43: seed = 16'd48913;
      7'd44: seed = 16'd48630;
      7'd45: seed = 16'd48349;
      7'd46: seed = 16'd48072;
      7'd47: seed = 16'd47798;
      7'd48: seed = 16'd47528;
      7'd49: seed = 16'd47260;
      7'd50: seed = 16'd46995;
      7'd51: seed = 16'd46733;
      7'd52: seed = 16'd46474;
      7'd53: seed = 16'd46218;
      7'd54: seed = 16'd45965;
      7'd55: seed = 16'd45714;
      7'd56: seed = 16'd45467;
      7'd57: seed = 16'd45222;
      7'd58: seed = 16'd44979;
      7'd59: seed = 16'd44739;
      7'd60: seed = 16'd44502;
      7'd61: seed = 16'd44267;
      7'd62: seed = 16'd44035;
      7'd63: seed = 16'd43805;
      7'd64: seed = 16'd43577;
      7'd65: seed = 16'd43352;
      7'd66: seed = 16'd43129;
      7'd67: seed = 16'd42908;
      7'd68: seed = 16'd42690;
      7'd69: seed = 16'd42474;
      7'd70: seed = 16'd42260;
      7'd71: seed = 16'd42048;
      7'd72: seed = 16'd41838;
      7'd73: seed = 16'd41631;
      7'd74: seed = 16'd41425;
      7'd75: seed = 16'd41222;
      7'd76: seed = 16'd41020;
      7'd77: seed = 16'd40820;
      7'd78: seed = 16'd40623;
      7'd79: seed = 16'd40427;
      7'd80: seed = 16'd40233;
      7'd81: seed = 16'd40041;
      7'd82: seed = 16'd39851;
      7'd83: seed = 16'd39662;
      7'd84: seed = 16'd39476;
      7'd85: seed = 16'd39291;
      7'd86: seed = 16'd39108;
      7'd87: seed = 16'd38926;
      7'd88: seed = 16'd38746;
      7'd89: seed = 16'd38568;
      7'd90: seed = 16'd38392;
      7'd91: seed = 16'd38217;
      7'd92: seed = 16'd38044;
      7'd93: seed = 16'd37872;
      7'd94: seed = 16'd37702;
      7'd95: seed = 16'd37533;
      7'd96: seed = 16'd37366;
      7'd97: seed = 16'd37200;
      7'd98: seed = 16'd37036;
      7'd99: seed = 16'd36873;
      7'd100: seed = 16'd36712;
      7'd101: seed = 16'd36552;
      7'd102: seed = 16'd36393;
      7'd103: seed = 16'd36236;
      7'd104: seed = 16'd36080;
      7'd105: seed = 16'd35926;
      7'd106: seed = 16'd35772;
      7'd107: seed = 16'd35620;
      7'd108: seed = 16'd35470;
      7'd109: seed = 16'd35320;
      7'd110: seed = 16'd35172;
      7'd111: seed = 16'd35026;
      7'd112: seed = 16'd34880;
      7'd113: seed = 16'd34735;
      7'd114: seed = 16'd34592;
      7'd115: seed = 16'd34450;
      7'd116: seed = 16'd34309;
      7'd117: seed = 16'd34169;
      7'd118: seed = 16'd34031;
      7'd119: seed = 16'd33893;
      7'd120: seed = 16'd33757;
      7'd121: seed = 16'd33622;
      7'd122: seed = 16'd33487;
      7'd123: seed = 16'd33354;
      7'd124: seed = 16'd33222;
      7'd125: seed = 16'd33091;
      7'd126: seed = 16'd32961;
      7'd127: seed = 16'd32832;
      default: seed = {SEED_W{1'b1}};
    endcase
  end

  always @(posedge clk) begin
    mantissa_reg <= s_mantissa;
    seed_reg <= seed;
  end

  // Multiply the mantissa by the seed bytes
  always @(posedge clk) begin
    product_high_reg <= mantissa_reg * seed_reg[SEED_W-1:BYTE_W];
    product_low_reg <= mantissa_reg * seed_reg[BYTE_W-1:0];
    seed_half_reg <= seed_reg;
  end

  // Join the bytes, d r0 in Q1.31
  always @(posedge clk) begin
    product_reg <= {product_high_reg, {BYTE_W{1'b0}}} + {{BYTE_W{1'b0}}, product_low_reg};
    seed_product_reg <= seed_half_reg;
  end

  // Form 2 - d r0 in Q1.16, rounded
  assign correction_full = {1'b1, {PRODUCT_W{1'b0}}} - {1'b0, product_reg} + (1 << 14);

  always @(posedge clk) begin
    correction_reg <= correction_full[PRODUCT_W-1-:CORRECTION_W];
    seed_correction_reg <= seed_product_reg;
  end

  // Multiply the seed by the correction bytes
  always @(posedge clk) begin
    refine_high_reg <= seed_correction_reg * correction_reg[CORRECTION_W-1:BYTE_W];
    refine_low_reg  <= seed_correction_reg * correction_reg[BYTE_W-1:0];
  end

  // Newton step r1 = r0 (2 - d r0), rounded to Q1.16
  assign refined = {refine_high_reg, {BYTE_W{1'b0}}}
      + {{(CORRECTION_W - BYTE_W) {1'b0}}, refine_low_reg} + (1 << 15);

  always @(posedge clk) begin
    reciprocal_reg <= refined[SEED_W+CORRECTION_W-1-:RECIP_W];
  end

  assign m_valid = valid_reg[LATENCY-1];

  // Bits dropped by the rounding
  wire unused_bits;

  assign unused_bits = &{
    1'b0,
    correction_full[PRODUCT_W],
    correction_full[PRODUCT_W-CORRECTION_W-1:0],
    refined[SEED_W+CORRECTION_W-RECIP_W-1:0]
  };
  assign m_reciprocal = reciprocal_reg;

endmodule
