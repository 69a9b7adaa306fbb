// Step derivation from the sample rates

module ool_rate_div (
    input  wire        clk,
    input  wire        rst,
    input  wire        start,
    input  wire [31:0] adc_rate,
    input  wire [31:0] el_rate,
    input  wire [31:0] if_freq,
    output reg  [31:0] nco_if,
    output reg  [31:0] nco_carrier,
    output reg  [31:0] rate_step,
    output reg  [10:0] search_range_2k,
    output reg  [10:0] search_range_8k,
    output wire        ready
);

  // Jobs of the serial divider
  localparam [2:0] JOB_NCO_IF = 3'd0;
  localparam [2:0] JOB_NCO_CARRIER = 3'd1;
  localparam [2:0] JOB_RATE_STEP = 3'd2;
  localparam [2:0] JOB_RANGE_2K = 3'd3;
  localparam [2:0] JOB_RANGE_8K = 3'd4;
  localparam [2:0] JOB_LAST = JOB_RANGE_8K;
  localparam [6:0] DIVIDE_STEPS = 7'd65;

  // The integer search covers 280 kHz on either side
  localparam [63:0] RANGE_2K_NUMERATOR = 64'd280000 * 64'd2048;
  localparam [63:0] RANGE_8K_NUMERATOR = 64'd280000 * 64'd8192;

  reg         busy_reg;
  reg         ready_reg;
  reg  [ 2:0] job_reg;
  reg  [ 6:0] step_reg;
  reg  [63:0] numerator_reg;
  reg  [31:0] divisor_reg;
  reg  [32:0] remainder_reg;
  reg  [31:0] quotient_reg;

  // Select the job's operands
  reg  [63:0] job_numerator;
  reg  [31:0] job_divisor;

  always @(*) begin
    case (job_reg)
      JOB_NCO_IF: begin
        job_numerator = {if_freq, 32'd0};
        job_divisor   = adc_rate;
      end
      JOB_NCO_CARRIER: begin
        job_numerator = {11'd0, el_rate, 21'd0};
        job_divisor   = adc_rate;
      end
      JOB_RATE_STEP: begin
        job_numerator = {3'd0, adc_rate, 29'd0};
        job_divisor   = el_rate;
      end
      JOB_RANGE_2K: begin
        job_numerator = RANGE_2K_NUMERATOR;
        job_divisor   = el_rate;
      end
      default: begin
        job_numerator = RANGE_8K_NUMERATOR;
        job_divisor   = el_rate;
      end
    endcase
  end

  // Restoring division, one quotient bit per cycle
  wire [32:0] shifted = {remainder_reg[31:0], numerator_reg[63]};
  wire [32:0] difference = shifted - {1'b0, divisor_reg};
  wire        take = ~difference[32];
  wire [32:0] remainder_next = take ? difference : shifted;
  wire [31:0] quotient_next = {quotient_reg[30:0], take};
  wire        division_done = busy_reg & (step_reg == DIVIDE_STEPS);

  // Round to nearest, or up for the search ranges
  wire [33:0] twice_remainder = {remainder_reg, 1'b0};
  wire        round_up = (job_reg >= JOB_RANGE_2K) ? (remainder_reg != 33'd0)
                                                   : (twice_remainder >= {2'b00, divisor_reg});
  wire [31:0] rounded = quotient_reg + {31'd0, round_up};

  always @(posedge clk) begin
    if (rst) begin
      busy_reg        <= 1'b0;
      ready_reg       <= 1'b0;
      job_reg         <= JOB_NCO_IF;
      step_reg        <= 7'd0;
      numerator_reg   <= 64'd0;
      divisor_reg     <= 32'd0;
      remainder_reg   <= 33'd0;
      quotient_reg    <= 32'd0;
      nco_if          <= 32'd0;
      nco_carrier     <= 32'd0;
      rate_step       <= 32'd0;
      search_range_2k <= 11'd0;
      search_range_8k <= 11'd0;
    end else if (start) begin
      busy_reg      <= 1'b1;
      ready_reg     <= 1'b0;
      job_reg       <= JOB_NCO_IF;
      step_reg      <= 7'd0;
      numerator_reg <= {if_freq, 32'd0};
      divisor_reg   <= adc_rate;
      remainder_reg <= 33'd0;
      quotient_reg  <= 32'd0;
    end else if (division_done) begin
      case (job_reg)
        JOB_NCO_IF:      nco_if <= rounded;
        JOB_NCO_CARRIER: nco_carrier <= rounded;
        JOB_RATE_STEP:   rate_step <= rounded;
        JOB_RANGE_2K:    search_range_2k <= rounded[10:0];
        default:         search_range_8k <= rounded[10:0];
      endcase
      if (job_reg == JOB_LAST) begin
        busy_reg  <= 1'b0;
        ready_reg <= 1'b1;
      end else begin
        job_reg       <= job_reg + 1'b1;
        step_reg      <= 7'd0;
        remainder_reg <= 33'd0;
        quotient_reg  <= 32'd0;
      end
    end else if (busy_reg) begin
      if (step_reg == 7'd0) begin
        numerator_reg <= job_numerator;
        divisor_reg   <= job_divisor;
        step_reg      <= 7'd1;
      end else begin
        numerator_reg <= {numerator_reg[62:0], 1'b0};
        remainder_reg <= remainder_next;
        quotient_reg  <= quotient_next;
        step_reg      <= step_reg + 1'b1;
      end
    end
  end

  assign ready = ready_reg;

endmodule
