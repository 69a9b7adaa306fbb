// Pipelined arctangent

module ool_atan #(
    parameter integer IN_W  = 32,
    parameter integer TAG_W = 1
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    input  wire [ IN_W-1:0] s_x,
    input  wire [ IN_W-1:0] s_y,
    input  wire [TAG_W-1:0] s_tag,
    output wire             m_valid,
    output wire [     15:0] m_angle,
    output wire [TAG_W-1:0] m_tag
);

  // One CORDIC vectoring step per stage. Angles are kept with 20 bits to
  // the full turn and rounded to 16 at the output.
  localparam integer STEPS = 16;
  localparam integer Z_W = 20;
  localparam [Z_W-1:0] HALF_TURN = 20'h80000;

  // The folded vector is normalized so that its larger component fills
  // MANT_W bits, and only those bits enter the rotations. Two guard bits
  // hold the CORDIC gain on a diagonal (2.33 times the larger component)
  // and one more the sign.
  localparam integer MANT_W = 21;
  localparam integer WORK_W = MANT_W + 3;
  localparam integer EXT_W = (IN_W > MANT_W) ? IN_W : MANT_W;
  localparam integer W = EXT_W + 3;
  localparam integer SHIFT_W = 6;
  localparam [SHIFT_W-1:0] TOP_BIT = EXT_W[SHIFT_W-1:0] - 1'b1;

  reg     [  STEPS+2:0] valid_reg;
  reg     [      W-1:0] fold_x_reg;
  reg     [      W-1:0] fold_y_reg;
  reg     [    Z_W-1:0] fold_z_reg;
  reg     [  TAG_W-1:0] fold_tag_reg;
  reg     [      W-1:0] norm_x_reg;
  reg     [      W-1:0] norm_y_reg;
  reg     [    Z_W-1:0] norm_z_reg;
  reg     [  TAG_W-1:0] norm_tag_reg;
  reg     [SHIFT_W-1:0] norm_shift_reg;
  reg     [ WORK_W-1:0] x_reg                [0:STEPS];
  reg     [ WORK_W-1:0] y_reg                [0:STEPS];
  reg     [    Z_W-1:0] z_reg                [0:STEPS];
  reg     [  TAG_W-1:0] tag_reg              [0:STEPS];
  reg     [       15:0] angle_reg;
  reg     [  TAG_W-1:0] angle_tag_reg;
  reg                   angle_valid_reg;

  wire    [      W-1:0] x_in;
  wire    [      W-1:0] y_in;
  wire    [      W-1:0] span;
  // Bits below the mantissa are dropped
  // verilator lint_off UNUSEDSIGNAL
  wire    [      W-1:0] shifted_x;
  wire    [      W-1:0] shifted_y;
  // verilator lint_on UNUSEDSIGNAL
  wire    [    Z_W-1:0] z_out = z_reg[STEPS];
  reg     [SHIFT_W-1:0] msb;
  integer               i;

  // Sign-extend, and pad short inputs below so the mantissa is never short
  generate
    if (EXT_W > IN_W) begin : g_pad
      assign x_in = {{3{s_x[IN_W-1]}}, s_x, {(EXT_W - IN_W) {1'b0}}};
      assign y_in = {{3{s_y[IN_W-1]}}, s_y, {(EXT_W - IN_W) {1'b0}}};
    end else begin : g_wide
      assign x_in = {{3{s_x[IN_W-1]}}, s_x};
      assign y_in = {{3{s_y[IN_W-1]}}, s_y};
    end
  endgenerate

  function [Z_W-1:0] step_angle;
    input integer step;
    begin
      case (step)
        0: step_angle = 20'd131072;
        1: step_angle = 20'd77376;
        2: step_angle = 20'd40884;
        3: step_angle = 20'd20753;
        4: step_angle = 20'd10417;
        5: step_angle = 20'd5213;
        6: step_angle = 20'd2607;
        7: step_angle = 20'd1304;
        8: step_angle = 20'd652;
        9: step_angle = 20'd326;
        10: step_angle = 20'd163;
        11: step_angle = 20'd81;
        12: step_angle = 20'd41;
        13: step_angle = 20'd20;
        14: step_angle = 20'd10;
        default: step_angle = 20'd5;
      endcase
    end
  endfunction

  function [WORK_W-1:0] shift_down;
    input [WORK_W-1:0] value;
    input integer amount;
    begin
      shift_down = $unsigned($signed(value) >>> amount);
    end
  endfunction

  // Valid chain
  always @(posedge clk) begin
    if (rst) begin
      valid_reg       <= {(STEPS + 3) {1'b0}};
      angle_valid_reg <= 1'b0;
    end else begin
      valid_reg       <= {valid_reg[STEPS+1:0], s_valid};
      angle_valid_reg <= valid_reg[STEPS+2];
    end
  end

  // Fold the left half-plane onto the right
  always @(posedge clk) begin
    if (s_x[IN_W-1]) begin
      fold_x_reg <= ~x_in + 1'b1;
      fold_y_reg <= ~y_in + 1'b1;
      fold_z_reg <= HALF_TURN;
    end else begin
      fold_x_reg <= x_in;
      fold_y_reg <= y_in;
      fold_z_reg <= {Z_W{1'b0}};
    end
    fold_tag_reg <= s_tag;
  end

  // Find the top bit of the larger component
  assign span = fold_x_reg | (fold_y_reg ^ {W{fold_y_reg[W-1]}});

  always @(*) begin
    msb = {SHIFT_W{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      if (span[i]) begin
        msb = i[SHIFT_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    norm_x_reg     <= fold_x_reg;
    norm_y_reg     <= fold_y_reg;
    norm_z_reg     <= fold_z_reg;
    norm_tag_reg   <= fold_tag_reg;
    norm_shift_reg <= (msb < TOP_BIT) ? (TOP_BIT - msb) : {SHIFT_W{1'b0}};
  end

  // Scale up and keep the mantissa with its guard bits
  assign shifted_x = norm_x_reg << norm_shift_reg;
  assign shifted_y = norm_y_reg << norm_shift_reg;

  always @(posedge clk) begin
    x_reg[0]   <= shifted_x[W-1-:WORK_W];
    y_reg[0]   <= shifted_y[W-1-:WORK_W];
    z_reg[0]   <= norm_z_reg;
    tag_reg[0] <= norm_tag_reg;
  end

  // Rotate towards the x axis
  always @(posedge clk) begin
    for (i = 0; i < STEPS; i = i + 1) begin
      if (y_reg[i][WORK_W-1]) begin
        x_reg[i+1] <= x_reg[i] - shift_down(y_reg[i], i);
        y_reg[i+1] <= y_reg[i] + shift_down(x_reg[i], i);
        z_reg[i+1] <= z_reg[i] - step_angle(i);
      end else begin
        x_reg[i+1] <= x_reg[i] + shift_down(y_reg[i], i);
        y_reg[i+1] <= y_reg[i] - shift_down(x_reg[i], i);
        z_reg[i+1] <= z_reg[i] + step_angle(i);
      end
      tag_reg[i+1] <= tag_reg[i];
    end
  end

  // Round to 16 bits of a turn
  always @(posedge clk) begin
    angle_reg     <= z_out[Z_W-1:Z_W-16] + {15'd0, z_out[Z_W-17]};
    angle_tag_reg <= tag_reg[STEPS];
  end

  assign m_valid = angle_valid_reg;
  assign m_angle = angle_reg;
  assign m_tag   = angle_tag_reg;

endmodule
