// Impulse-train learner

module ool_capture_train (
    clk,
    rst,
    learn,
    impulse_start,
    in_burst,
    overload_enter,
    learned,
    in_window
);

  localparam integer LEARN_W = 4;
  localparam integer INTERVAL_W = 20;
  localparam integer BURST_W = 8;
  localparam integer TOLERANCE = 32;
  localparam integer OLDER = 2;
  localparam integer PERIOD_MIN = 2048;
  localparam integer MISS_LIMIT = 3;
  localparam integer MISS_W = 2;
  localparam [INTERVAL_W-1:0] INTERVAL_MAX = {INTERVAL_W{1'b1}};
  localparam [INTERVAL_W-1:0] MARGIN = 2 * TOLERANCE[INTERVAL_W-1:0];
  localparam signed [INTERVAL_W:0] ERROR_HIGH = TOLERANCE[INTERVAL_W:0];
  localparam signed [INTERVAL_W:0] ERROR_LOW = -ERROR_HIGH;
  localparam signed [INTERVAL_W+1:0] SPACING_HIGH = TOLERANCE[INTERVAL_W+1:0];
  localparam signed [INTERVAL_W+1:0] SPACING_LOW = -SPACING_HIGH;
  localparam [LEARN_W-1:0] TRIPLE_AGREE = 2;

  input wire clk;
  input wire rst;
  input wire [LEARN_W-1:0] learn;
  input wire impulse_start;
  input wire in_burst;
  input wire overload_enter;
  output wire learned;
  output wire in_window;

  reg [INTERVAL_W-1:0] since_reg;
  reg [INTERVAL_W-1:0] interval_reg;
  reg [BURST_W-1:0] burst_length_reg;
  reg [LEARN_W-1:0] agree_reg;
  reg [MISS_W-1:0] miss_reg;
  reg learned_reg;
  reg [OLDER*INTERVAL_W-1:0] older_reg;
  reg [INTERVAL_W-1:0] train_age_reg;
  reg [INTERVAL_W-1:0] window_open_reg;
  reg [INTERVAL_W-1:0] window_close_reg;
  reg in_window_reg;
  reg window_end_reg;
  integer i;

  wire burst_accepted = impulse_start && (!learned_reg || in_window_reg);

  wire since_valid = since_reg != INTERVAL_MAX;
  wire signed [INTERVAL_W:0] interval_error = $signed(
      {1'b0, since_reg}
  ) - $signed(
      {1'b0, interval_reg}
  );
  wire interval_agrees = since_valid &&
      (interval_error <= ERROR_HIGH) && (interval_error >= ERROR_LOW);

  // Move a learned period a quarter of the way to each agreeing interval, so
  // that the jitter of one burst does not shift every later window
  wire [INTERVAL_W-1:0] interval_smoothed = interval_reg + {
    interval_error[INTERVAL_W], interval_error[INTERVAL_W:2]
  };

  // Find three evenly spaced starts, the newest one among them, in the last
  // four, so that a train is found between the bursts of a second source. Periods
  // under PERIOD_MIN are left alone, because the peaks of a periodic signal
  // just over the rails clip that often.
  function automatic evenly_spaced;
    input [INTERVAL_W-1:0] near;
    input [INTERVAL_W-1:0] far;
    reg signed [INTERVAL_W+1:0] error;
    begin
      error = $signed({1'b0, near, 1'b0}) - $signed({2'b00, far});
      evenly_spaced = (near >= PERIOD_MIN[INTERVAL_W-1:0]) && (far != INTERVAL_MAX) &&
          (error <= SPACING_HIGH) && (error >= SPACING_LOW);
    end
  endfunction

  wire [INTERVAL_W-1:0] age_1 = older_reg[0+:INTERVAL_W];
  wire [INTERVAL_W-1:0] age_2 = older_reg[INTERVAL_W+:INTERVAL_W];
  wire spaced_01 = evenly_spaced(since_reg, age_1);
  wire spaced_02 = evenly_spaced(since_reg, age_2);
  wire spaced_12 = evenly_spaced(age_1, age_2);
  wire triple_found = spaced_01 || spaced_02 || spaced_12;
  wire [INTERVAL_W-1:0] triple_period = (spaced_01 || spaced_02) ? since_reg : age_1;

  // Follow a candidate period from its own last start, and drop it once that
  // start plus the period has passed without a burst
  wire candidate = (agree_reg != {LEARN_W{1'b0}});
  wire signed [INTERVAL_W:0] train_error = $signed(
      {1'b0, train_age_reg}
  ) - $signed(
      {1'b0, interval_reg}
  );
  wire train_hit = candidate && (train_error <= ERROR_HIGH) && (train_error >= ERROR_LOW);
  wire train_passed = candidate && (train_error > ERROR_HIGH);
  wire [LEARN_W-1:0] agree_next = train_hit ? agree_reg + 1'b1 : TRIPLE_AGREE;

  always @(posedge clk) begin
    if (rst) begin
      since_reg        <= INTERVAL_MAX;
      interval_reg     <= {INTERVAL_W{1'b0}};
      burst_length_reg <= {BURST_W{1'b0}};
      agree_reg        <= {LEARN_W{1'b0}};
      miss_reg         <= {MISS_W{1'b0}};
      learned_reg      <= 1'b0;
      older_reg        <= {OLDER{INTERVAL_MAX}};
      train_age_reg    <= INTERVAL_MAX;
    end else begin
      if (since_valid) begin
        since_reg <= since_reg + 1'b1;
      end
      if (train_age_reg != INTERVAL_MAX) begin
        train_age_reg <= train_age_reg + 1'b1;
      end
      for (i = 0; i < OLDER; i = i + 1) begin
        if (older_reg[i*INTERVAL_W+:INTERVAL_W] != INTERVAL_MAX) begin
          older_reg[i*INTERVAL_W+:INTERVAL_W] <= older_reg[i*INTERVAL_W+:INTERVAL_W] + 1'b1;
        end
      end

      // Track the length of the current impulse
      if (burst_accepted) begin
        burst_length_reg <= {BURST_W{1'b0}};
      end else if (in_burst && (since_reg < {{(INTERVAL_W - BURST_W) {1'b0}}, {BURST_W{1'b1}}})) begin
        burst_length_reg <= since_reg[BURST_W-1:0];
      end

      if (learned_reg) begin
        // Follow the train and forget it after a few missed bursts
        if (impulse_start && in_window_reg) begin
          since_reg <= {INTERVAL_W{1'b0}};
          miss_reg  <= {MISS_W{1'b0}};
          if (interval_agrees) begin
            interval_reg <= interval_smoothed;
          end
        end else if (window_end_reg) begin
          since_reg <= since_reg - interval_reg + 1'b1;
          if (miss_reg == MISS_LIMIT[MISS_W-1:0] - 1'b1) begin
            learned_reg <= 1'b0;
            agree_reg   <= {LEARN_W{1'b0}};
            miss_reg    <= {MISS_W{1'b0}};
            older_reg   <= {OLDER{INTERVAL_MAX}};
          end else begin
            miss_reg <= miss_reg + 1'b1;
          end
        end
      end else if (overload_enter) begin
        // Restart the count, because an overload is no burst of a train
        since_reg <= INTERVAL_MAX;
        agree_reg <= {LEARN_W{1'b0}};
        older_reg <= {OLDER{INTERVAL_MAX}};
      end else if (impulse_start) begin
        // Count agreeing intervals until the train is learned
        since_reg <= {INTERVAL_W{1'b0}};
        older_reg <= {older_reg[(OLDER-1)*INTERVAL_W-1:0], since_reg};
        if (train_hit || ((!candidate || train_passed) && triple_found)) begin
          interval_reg  <= train_hit ? train_age_reg : triple_period;
          train_age_reg <= {INTERVAL_W{1'b0}};
          agree_reg     <= agree_next;
          if ((learn != {LEARN_W{1'b0}}) && (agree_next >= learn)) begin
            learned_reg <= 1'b1;
            miss_reg    <= {MISS_W{1'b0}};
          end
        end else if (train_passed) begin
          agree_reg <= {LEARN_W{1'b0}};
        end
      end else if (train_passed) begin
        agree_reg <= {LEARN_W{1'b0}};
      end
    end
  end

  // Place the window around the next predicted burst
  always @(posedge clk) begin
    if (rst) begin
      window_open_reg  <= {INTERVAL_W{1'b0}};
      window_close_reg <= {INTERVAL_W{1'b0}};
      in_window_reg    <= 1'b0;
      window_end_reg   <= 1'b0;
    end else begin
      window_open_reg <= (interval_reg > MARGIN) ? interval_reg - MARGIN : {INTERVAL_W{1'b0}};
      window_close_reg <= interval_reg + {{(INTERVAL_W - BURST_W) {1'b0}}, burst_length_reg} +
          MARGIN;
      in_window_reg <= (since_reg + 1'b1 >= window_open_reg) &&
          (since_reg + 1'b1 <= window_close_reg);
      window_end_reg <= learned_reg && (since_reg + 1'b1 == window_close_reg);
    end
  end

  assign learned   = learned_reg;
  assign in_window = in_window_reg;

endmodule
