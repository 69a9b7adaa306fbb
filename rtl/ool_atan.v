// Pipelined arctangent

module ool_atan #(
    parameter integer IN_W  = 32,
    parameter integer TAG_W = 8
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
  localparam integer W = IN_W + 2;
  localparam integer Z_W = 20;
  localparam [Z_W-1:0] HALF_TURN = 20'h80000;
  localparam [5:0] TOP_BIT = W[5:0] - 6'd3;

  reg     [STEPS+2:0] valid_reg;
  reg     [    W-1:0] x_reg                          [0:STEPS];
  reg     [    W-1:0] y_reg                          [0:STEPS];
  reg     [  Z_W-1:0] z_reg                          [0:STEPS];
  reg     [TAG_W-1:0] tag_reg                        [0:STEPS];
  reg     [    W-1:0] fold_x_reg;
  reg     [    W-1:0] fold_y_reg;
  reg     [  Z_W-1:0] fold_z_reg;
  reg     [TAG_W-1:0] fold_tag_reg;
  reg     [    W-1:0] norm_x_reg;
  reg     [    W-1:0] norm_y_reg;
  reg     [  Z_W-1:0] norm_z_reg;
  reg     [TAG_W-1:0] norm_tag_reg;
  reg     [      5:0] norm_shift_reg;
  wire    [    W-1:0] span;
  reg     [      5:0] msb;
  reg     [     15:0] angle_reg;
  reg     [TAG_W-1:0] angle_tag_reg;
  reg                 angle_valid_reg;

  wire    [    W-1:0] x_in = {{2{s_x[IN_W-1]}}, s_x};
  wire    [    W-1:0] y_in = {{2{s_y[IN_W-1]}}, s_y};
  wire    [  Z_W-1:0] z_out = z_reg[STEPS];
  integer             i;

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

  function [W-1:0] shift_down;
    input [W-1:0] value;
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

  // Scale small vectors up so that the rotations keep their precision
  assign span = fold_x_reg | (fold_y_reg ^ {W{fold_y_reg[W-1]}});

  always @(*) begin
    msb = 6'd0;
    for (i = 0; i < W; i = i + 1) begin
      if (span[i]) begin
        msb = i[5:0];
      end
    end
  end

  always @(posedge clk) begin
    norm_x_reg     <= fold_x_reg;
    norm_y_reg     <= fold_y_reg;
    norm_z_reg     <= fold_z_reg;
    norm_tag_reg   <= fold_tag_reg;
    norm_shift_reg <= (msb < TOP_BIT) ? (TOP_BIT - msb) : 6'd0;
  end

  always @(posedge clk) begin
    x_reg[0]   <= norm_x_reg << norm_shift_reg;
    y_reg[0]   <= norm_y_reg << norm_shift_reg;
    z_reg[0]   <= norm_z_reg;
    tag_reg[0] <= norm_tag_reg;
  end

  // Rotate towards the x axis
  always @(posedge clk) begin
    for (i = 0; i < STEPS; i = i + 1) begin
      if (y_reg[i][W-1]) begin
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
