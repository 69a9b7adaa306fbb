// Pipelined vectoring arctangent

module ool_acq_atan #(
    parameter integer IN_W = 18,
    parameter integer ANGLE_W = 16
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      s_valid,
    input  wire signed [   IN_W-1:0] s_x,
    input  wire signed [   IN_W-1:0] s_y,
    output wire                      m_valid,
    output wire        [ANGLE_W-1:0] m_angle
);

  // Two guard bits for the CORDIC gain and two fraction bits below the input
  localparam integer ITERATIONS = 15;
  localparam integer FRACTION_BITS = 2;
  localparam integer WORK_W = IN_W + 2 + FRACTION_BITS;

  // Rotation angles atan(2^-i) in units of 2^-16 turn
  function automatic [ANGLE_W-1:0] step_angle;
    input integer index;
    begin
      case (index)
        0: step_angle = 16'd8192;
        1: step_angle = 16'd4836;
        2: step_angle = 16'd2555;
        3: step_angle = 16'd1297;
        4: step_angle = 16'd651;
        5: step_angle = 16'd326;
        6: step_angle = 16'd163;
        7: step_angle = 16'd81;
        8: step_angle = 16'd41;
        9: step_angle = 16'd20;
        10: step_angle = 16'd10;
        11: step_angle = 16'd5;
        12: step_angle = 16'd3;
        13: step_angle = 16'd1;
        14: step_angle = 16'd1;
        default: step_angle = 16'd0;
      endcase
    end
  endfunction

  reg valid_reg[0:ITERATIONS];
  reg signed [WORK_W-1:0] x_reg[0:ITERATIONS];
  reg signed [WORK_W-1:0] y_reg[0:ITERATIONS];
  reg [ANGLE_W-1:0] z_reg[0:ITERATIONS];

  // Fold the left half plane onto the right
  wire signed [WORK_W-1:0] x_wide = {{2{s_x[IN_W-1]}}, s_x, {FRACTION_BITS{1'b0}}};
  wire signed [WORK_W-1:0] y_wide = {{2{s_y[IN_W-1]}}, s_y, {FRACTION_BITS{1'b0}}};

  always @(posedge clk) begin
    if (rst) begin
      valid_reg[0] <= 1'b0;
    end else begin
      valid_reg[0] <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      x_reg[0] <= s_x[IN_W-1] ? -x_wide : x_wide;
      y_reg[0] <= s_x[IN_W-1] ? -y_wide : y_wide;
      z_reg[0] <= s_x[IN_W-1] ? {1'b1, {(ANGLE_W - 1) {1'b0}}} : {ANGLE_W{1'b0}};
    end
  end

  // Rotate towards the x axis, one step per stage
  genvar stage;
  generate
    for (stage = 0; stage < ITERATIONS; stage = stage + 1) begin : g_stage
      wire rotate_down = !y_reg[stage][WORK_W-1];

      always @(posedge clk) begin
        if (rst) begin
          valid_reg[stage+1] <= 1'b0;
        end else begin
          valid_reg[stage+1] <= valid_reg[stage];
        end
      end

      always @(posedge clk) begin
        if (valid_reg[stage]) begin
          if (rotate_down) begin
            x_reg[stage+1] <= x_reg[stage] + (y_reg[stage] >>> stage);
            y_reg[stage+1] <= y_reg[stage] - (x_reg[stage] >>> stage);
            z_reg[stage+1] <= z_reg[stage] + step_angle(stage);
          end else begin
            x_reg[stage+1] <= x_reg[stage] - (y_reg[stage] >>> stage);
            y_reg[stage+1] <= y_reg[stage] + (x_reg[stage] >>> stage);
            z_reg[stage+1] <= z_reg[stage] - step_angle(stage);
          end
        end
      end
    end
  endgenerate

  assign m_valid = valid_reg[ITERATIONS];
  assign m_angle = z_reg[ITERATIONS];

endmodule
