// Integer search scores and decision

module ool_acq_score #(
    parameter integer CORR_W  = 29,
    parameter integer SHIFT_W = 12
) (
    clk,
    rst,
    clear,
    margin,
    s_valid,
    s_final,
    s_score,
    s_shift,
    m_done,
    m_found,
    m_pass,
    m_shift
);

  localparam integer MARGIN_W = 8;
  localparam integer DECIDE_W = CORR_W + MARGIN_W + 3;
  localparam integer SCORE_W = CORR_W + 1;

  input wire clk;
  input wire rst;
  input wire clear;
  input wire [MARGIN_W-1:0] margin;

  // Scores C(s) in order of the shift
  input wire s_valid;
  input wire s_final;
  input wire [CORR_W-1:0] s_score;
  input wire signed [SHIFT_W-1:0] s_shift;

  // Best shift and margin test, settled three cycles after m_done
  output wire m_done;
  output wire m_found;
  output wire m_pass;
  output wire [SHIFT_W-1:0] m_shift;

  // Contrast each score with its two neighbouring shifts, 2 C(s) - C(s-1) -
  // C(s+1). It cancels the mean bin power and the channel's slow ripple, which
  // a plain sum keeps: with one branch at 10 dB on two paths the runner-up of
  // the plain sum often comes within 1.4 of the best. The range runs one shift
  // wider on each side for the neighbours.
  reg [1:0] seen_reg;
  reg [CORR_W-1:0] centre_reg;
  reg [CORR_W-1:0] before_reg;
  reg side_valid_reg;
  reg side_final_reg;
  reg [CORR_W:0] sides_reg;
  reg [CORR_W-1:0] side_centre_reg;
  reg signed [SHIFT_W-1:0] side_shift_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      seen_reg <= 2'd0;
      side_valid_reg <= 1'b0;
      side_final_reg <= 1'b0;
    end else begin
      side_valid_reg <= s_valid && seen_reg == 2'd2;
      side_final_reg <= s_final;
      if (s_valid && seen_reg != 2'd2) begin
        seen_reg <= seen_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      before_reg <= centre_reg;
      centre_reg <= s_score;
      sides_reg <= {1'b0, before_reg} + {1'b0, s_score};
      side_centre_reg <= centre_reg;
      side_shift_reg <= s_shift - 1'b1;
    end
  end

  // Negative contrasts count as zero
  wire signed [SCORE_W:0] contrast = $signed(
      {1'b0, side_centre_reg, 1'b0}
  ) - $signed(
      {1'b0, sides_reg}
  );
  reg excess_valid_reg;
  reg excess_final_reg;
  reg [SCORE_W-1:0] excess_reg;
  reg signed [SHIFT_W-1:0] excess_shift_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      excess_valid_reg <= 1'b0;
      excess_final_reg <= 1'b0;
    end else begin
      excess_valid_reg <= side_valid_reg;
      excess_final_reg <= side_final_reg;
    end
  end

  always @(posedge clk) begin
    if (side_valid_reg) begin
      excess_reg <= contrast[SCORE_W] ? {SCORE_W{1'b0}} : contrast[SCORE_W-1:0];
      excess_shift_reg <= side_shift_reg;
    end
  end

  // Best and runner-up
  reg best_valid_reg;
  reg [SCORE_W-1:0] best_reg;
  reg [SCORE_W-1:0] second_reg;
  reg signed [SHIFT_W-1:0] best_shift_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      best_valid_reg <= 1'b0;
      best_reg <= {SCORE_W{1'b0}};
      second_reg <= {SCORE_W{1'b0}};
      best_shift_reg <= {SHIFT_W{1'b0}};
    end else if (excess_valid_reg) begin
      if (!best_valid_reg || excess_reg > best_reg) begin
        best_valid_reg <= 1'b1;
        best_reg <= excess_reg;
        best_shift_reg <= excess_shift_reg;
        second_reg <= best_valid_reg ? best_reg : {SCORE_W{1'b0}};
      end else if (excess_reg > second_reg) begin
        second_reg <= excess_reg;
      end
    end
  end

  // Margin test by multiplication
  // Compare best * 16 with second * (16 + margin), the product split over
  // three stages because its carry chain alone fills a cycle
  localparam integer HALF_MARGIN_W = MARGIN_W / 2;
  localparam integer PART_W = SCORE_W + HALF_MARGIN_W;

  reg [MARGIN_W-1:0] margin_reg;
  reg [  PART_W-1:0] margin_low_reg;
  reg [  PART_W-1:0] margin_high_reg;
  reg [DECIDE_W-1:0] margin_product_reg;
  reg [DECIDE_W-1:0] best_scaled_reg;
  reg [DECIDE_W-1:0] second_scaled_reg;

  always @(posedge clk) begin
    margin_reg <= margin;
    margin_low_reg <= second_reg * margin_reg[HALF_MARGIN_W-1:0];
    margin_high_reg <= second_reg * margin_reg[MARGIN_W-1:HALF_MARGIN_W];
    margin_product_reg <= {{(DECIDE_W - PART_W) {1'b0}}, margin_low_reg} +
        {{(DECIDE_W - PART_W - HALF_MARGIN_W) {1'b0}}, margin_high_reg, {HALF_MARGIN_W{1'b0}}};
    best_scaled_reg <= {{(DECIDE_W - SCORE_W - 4) {1'b0}}, best_reg, 4'b0000};
    second_scaled_reg <= {{(DECIDE_W - SCORE_W - 4) {1'b0}}, second_reg, 4'b0000} +
        margin_product_reg;
  end

  assign m_done  = excess_final_reg;
  assign m_found = best_valid_reg;
  assign m_pass  = best_scaled_reg > second_scaled_reg;
  assign m_shift = best_shift_reg;

endmodule
