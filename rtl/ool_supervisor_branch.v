// Branch quality and branch states

module ool_supervisor_branch #(
    parameter integer NUM_BRANCHES = 4
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      start,
    input  wire                      stop,
    input  wire [  NUM_BRANCHES-1:0] branch_en,
    input  wire [               7:0] quality_thr,
    input  wire [               3:0] lock_recover,
    // Continual-pilot sums of tracked symbols
    input  wire                      s_cp_valid,
    input  wire [               1:0] s_cp_branch,
    input  wire [              15:0] s_cp_symbol,
    input  wire [              31:0] s_cp_sum_i,
    input  wire [              31:0] s_cp_sum_q,
    input  wire [              31:0] s_cp_energy,
    input  wire                      cp_energy_ok,
    input  wire                      cp_blank_ok,
    // Decision per branch and symbol
    output reg                       dec_valid,
    output reg  [               1:0] dec_branch,
    output reg  [              15:0] dec_symbol,
    output reg                       dec_admit,
    output reg                       dec_node,
    // Branch events
    output reg                       ev_valid,
    output reg  [               3:0] ev_code,
    output reg  [               1:0] ev_branch,
    output reg  [              15:0] ev_symbol,
    output wire [2*NUM_BRANCHES-1:0] bstate
);

  `include "ool_defs.vh"

  localparam integer NB = NUM_BRANCHES;
  localparam integer STAGES = 7;
  localparam integer NARROW_W = 16;
  localparam integer TAG_W = 2 + SYM_W + 2;

  // Admission needs every linear-interpolation node of the symbol, which
  // reach three symbols back, to come from a passing symbol.
  localparam [SYM_W-1:0] NODE_REACH = 16'd3;

  // Quality pipeline
  reg     [   TAG_W-1:0] tag_reg         [1:STAGES];
  reg     [    STAGES:1] valid_reg;
  reg     [        31:0] abs_i_reg;
  reg     [        31:0] abs_q_reg;
  reg     [        23:0] part_high_reg;
  reg     [        23:0] part_low_reg;
  reg     [        31:0] abs_i2_reg;
  reg     [        31:0] abs_q2_reg;
  // The low byte of the product is below the comparison's resolution
  // verilator lint_off UNUSEDSIGNAL
  reg     [        39:0] limit_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg     [        31:0] abs_i3_reg;
  reg     [        31:0] abs_q3_reg;
  reg     [        31:0] ref3_reg;
  reg     [         4:0] shift_reg;
  reg     [NARROW_W-1:0] narrow_i_reg;
  reg     [NARROW_W-1:0] narrow_q_reg;
  reg     [NARROW_W-1:0] narrow_ref_reg;
  reg     [        31:0] square_i_reg;
  reg     [        31:0] square_q_reg;
  reg     [        31:0] square_ref_reg;
  reg     [        32:0] power_reg;
  reg     [        31:0] square_ref2_reg;
  reg                    quality_reg;

  // Branch state
  reg     [         1:0] state_reg       [0:MAX_BRANCHES-1];
  reg     [         3:0] run_reg         [0:MAX_BRANCHES-1];
  reg     [   SYM_W-1:0] last_symbol_reg [0:MAX_BRANCHES-1];
  reg     [   SYM_W-1:0] admit_from_reg  [0:MAX_BRANCHES-1];

  wire    [        31:0] ref_value;
  wire    [        31:0] span;
  reg     [         4:0] msb;
  wire    [   TAG_W-1:0] tag_out;
  wire    [         1:0] out_branch;
  wire    [   SYM_W-1:0] out_symbol;
  wire                   out_energy_ok;
  wire                   out_blank_ok;
  wire                   passed;
  wire    [         3:0] recover_need;
  wire    [         3:0] run_next;
  wire                   run_continues;
  wire    [   SYM_W-1:0] admit_diff;
  integer                k;
  genvar g;

  // Magnitudes
  always @(posedge clk) begin
    abs_i_reg  <= s_cp_sum_i[31] ? (~s_cp_sum_i + 1'b1) : s_cp_sum_i;
    abs_q_reg  <= s_cp_sum_q[31] ? (~s_cp_sum_q + 1'b1) : s_cp_sum_q;
  end

  // Copy the host's threshold next to its products, once for each half of the
  // energy word, to keep fan-out low. The host register sits far away with
  // loads of its own, and a change takes effect one cycle later.
  (* keep *) reg [7:0] thr_low_half_reg;
  (* keep *) reg [7:0] thr_high_half_reg;

  always @(posedge clk) begin
    thr_low_half_reg  <= quality_thr;
    thr_high_half_reg <= quality_thr;
  end

  // Threshold times each half of the energy, joined in the next stage
  always @(posedge clk) begin
    part_high_reg <= {8'd0, s_cp_energy[31:16]} * {16'd0, thr_high_half_reg};
    part_low_reg  <= {8'd0, s_cp_energy[15:0]} * {16'd0, thr_low_half_reg};
  end

  always @(posedge clk) begin
    abs_i2_reg <= abs_i_reg;
    abs_q2_reg <= abs_q_reg;
    limit_reg  <= {part_high_reg, 16'd0} + {16'd0, part_low_reg};
  end

  // Common scale so that the largest value fits 16 bits
  assign ref_value = limit_reg[39:8];
  assign span = abs_i2_reg | abs_q2_reg | ref_value;

  always @(*) begin
    msb = 5'd0;
    for (k = 0; k < 32; k = k + 1) begin
      if (span[k]) begin
        msb = k[4:0];
      end
    end
  end

  always @(posedge clk) begin
    abs_i3_reg <= abs_i2_reg;
    abs_q3_reg <= abs_q2_reg;
    ref3_reg   <= ref_value;
    shift_reg  <= (msb > 5'd15) ? (msb - 5'd15) : 5'd0;
  end

  always @(posedge clk) begin
    narrow_i_reg   <= narrow(abs_i3_reg, shift_reg);
    narrow_q_reg   <= narrow(abs_q3_reg, shift_reg);
    narrow_ref_reg <= narrow(ref3_reg, shift_reg);
  end

  // verilator lint_off UNUSEDSIGNAL
  function [NARROW_W-1:0] narrow;
    input [31:0] value;
    input [4:0] shift;
    reg [31:0] shifted;
    begin
      shifted = value >> shift;
      narrow  = shifted[NARROW_W-1:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Compare |cp|^2 against (thr/256 energy)^2
  always @(posedge clk) begin
    square_i_reg   <= narrow_i_reg * narrow_i_reg;
    square_q_reg   <= narrow_q_reg * narrow_q_reg;
    square_ref_reg <= narrow_ref_reg * narrow_ref_reg;
  end

  always @(posedge clk) begin
    power_reg       <= {1'b0, square_i_reg} + {1'b0, square_q_reg};
    square_ref2_reg <= square_ref_reg;
  end

  always @(posedge clk) begin
    quality_reg <= power_reg > {1'b0, square_ref2_reg};
  end

  // Tags travel beside the data
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-1:1], s_cp_valid};
    end
  end

  always @(posedge clk) begin
    tag_reg[1] <= {s_cp_branch, s_cp_symbol, cp_energy_ok, cp_blank_ok};
    for (k = 2; k <= STAGES; k = k + 1) begin
      tag_reg[k] <= tag_reg[k-1];
    end
  end

  assign tag_out = tag_reg[STAGES];
  assign out_branch = tag_out[TAG_W-1-:2];
  assign out_symbol = tag_out[2+:SYM_W];
  assign out_energy_ok = tag_out[1];
  assign out_blank_ok = tag_out[0];
  assign passed = quality_reg && out_energy_ok;

  // Consecutive passes while lost
  assign recover_need = (lock_recover == 4'd0) ? 4'd1 : lock_recover;
  assign run_continues = (run_reg[out_branch] != 4'd0)
      && (out_symbol == last_symbol_reg[out_branch] + 1'b1);
  assign run_next = run_continues ? ((run_reg[out_branch] == 4'hF) ? 4'hF : run_reg[out_branch] + 1'b1) : 4'd1;
  assign admit_diff = out_symbol - admit_from_reg[out_branch];

  // Branch state machine, one decision per symbol and branch
  always @(posedge clk) begin
    if (rst) begin
      dec_valid  <= 1'b0;
      dec_branch <= 2'd0;
      dec_symbol <= {SYM_W{1'b0}};
      dec_admit  <= 1'b0;
      dec_node   <= 1'b0;
      ev_valid   <= 1'b0;
      ev_code    <= 4'd0;
      ev_branch  <= 2'd0;
      ev_symbol  <= {SYM_W{1'b0}};
      for (k = 0; k < NB; k = k + 1) begin
        state_reg[k]       <= BST_OFF;
        run_reg[k]         <= 4'd0;
        last_symbol_reg[k] <= {SYM_W{1'b0}};
        admit_from_reg[k]  <= {SYM_W{1'b0}};
      end
    end else begin
      dec_valid <= 1'b0;
      ev_valid  <= 1'b0;

      if (stop) begin
        for (k = 0; k < NB; k = k + 1) begin
          state_reg[k] <= BST_OFF;
          run_reg[k]   <= 4'd0;
        end
      end else if (start) begin
        for (k = 0; k < NB; k = k + 1) begin
          state_reg[k] <= branch_en[k] ? BST_VALID : BST_OFF;
          run_reg[k]   <= 4'd0;
        end
      end else if (valid_reg[STAGES]) begin
        dec_valid                   <= 1'b1;
        dec_branch                  <= out_branch;
        dec_symbol                  <= out_symbol;
        dec_admit                   <= 1'b0;
        dec_node                    <= passed && out_blank_ok && branch_en[out_branch];
        ev_branch                   <= out_branch;
        ev_symbol                   <= out_symbol;
        last_symbol_reg[out_branch] <= out_symbol;

        if (!branch_en[out_branch]) begin
          state_reg[out_branch] <= BST_OFF;
          run_reg[out_branch]   <= 4'd0;
        end else begin
          case (state_reg[out_branch])
            BST_VALID: begin
              if (passed) begin
                dec_admit <= out_blank_ok;
              end else begin
                state_reg[out_branch] <= BST_LOST;
                run_reg[out_branch]   <= 4'd0;
                ev_valid              <= 1'b1;
                ev_code               <= EV_EXCLUDED;
              end
            end

            BST_RECOVERING: begin
              if (!passed) begin
                state_reg[out_branch] <= BST_LOST;
                run_reg[out_branch]   <= 4'd0;
              end else if (!admit_diff[SYM_W-1]) begin
                state_reg[out_branch] <= BST_VALID;
                dec_admit             <= out_blank_ok;
                ev_valid              <= 1'b1;
                ev_code               <= EV_READMITTED;
              end
            end

            default: begin
              // LOST, or enabled while running
              if (!passed) begin
                state_reg[out_branch] <= BST_LOST;
                run_reg[out_branch]   <= 4'd0;
              end else begin
                run_reg[out_branch] <= run_next;
                if (!run_continues) begin
                  admit_from_reg[out_branch] <= out_symbol + NODE_REACH;
                end
                if (run_next >= recover_need) begin
                  state_reg[out_branch] <= BST_RECOVERING;
                  ev_valid              <= 1'b1;
                  ev_code               <= EV_RECOVERING;
                  // Admit at once when the run already covers the nodes
                  if (run_continues && !admit_diff[SYM_W-1]) begin
                    state_reg[out_branch] <= BST_VALID;
                    dec_admit             <= out_blank_ok;
                    ev_code               <= EV_READMITTED;
                  end
                end else begin
                  state_reg[out_branch] <= BST_LOST;
                end
              end
            end
          endcase
        end
      end
    end
  end

  // Disabled branches read as OFF
  generate
    for (g = 0; g < NB; g = g + 1) begin : g_state
      assign bstate[2*g+:2] = branch_en[g] ? state_reg[g] : BST_OFF;
    end
  endgenerate

endmodule
