// Symbol metadata table

module ool_supervisor_meta #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer META_TABLE_W = 2112,
    parameter integer NODE_TABLE_W = 64
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    clear,
    // New symbol from the sequencer
    input  wire                    issue_valid,
    input  wire [            15:0] issue_symbol,
    input  wire [            15:0] issue_offset,
    input  wire [NUM_BRANCHES-1:0] issue_mask,
    input  wire [             3:0] issue_epoch,
    input  wire                    issue_mode,
    input  wire [             1:0] issue_guard,
    input  wire                    issue_send,
    input  wire                    issue_tracked,
    // Window statistics
    input  wire                    s_stat_valid,
    input  wire [             1:0] s_stat_branch,
    input  wire [            15:0] s_stat_symbol,
    input  wire [            13:0] s_stat_blank,
    input  wire [            31:0] s_stat_energy,
    input  wire [            15:0] energy_floor,
    input  wire [            13:0] blank_limit,
    // Forward transform exponents
    input  wire                    s_bin_valid,
    input  wire                    s_bin_first,
    input  wire [             5:0] s_bin_exp,
    input  wire [            18:0] s_bin_tag,
    // Routed transforms
    input  wire                    routed_valid,
    input  wire [            15:0] routed_symbol,
    // Branch decisions
    input  wire                    dec_valid,
    input  wire [             1:0] dec_branch,
    input  wire [            15:0] dec_symbol,
    input  wire                    dec_admit,
    input  wire                    dec_node,
    // Lookup for an arriving continual-pilot sum
    input  wire [             1:0] cp_branch,
    input  wire [            15:0] cp_symbol,
    output wire                    cp_tracked,
    output wire                    cp_energy_ok,
    output wire                    cp_blank_ok,
    // Symbol completion in index order
    input  wire                    ptr_load,
    input  wire [            15:0] ptr_value,
    output reg                     complete_valid,
    output reg  [            15:0] complete_symbol,
    output reg  [NUM_BRANCHES-1:0] complete_mask,
    // Lookup by symbol index for the pass sequencer
    input  wire [            15:0] look_symbol,
    output wire                    look_send,
    // Cascade symbol accepted for a pass
    input  wire                    casc_accepted,
    input  wire [            15:0] casc_symbol,
    // Whole table and the usable pilot nodes, entry e at [e*MAX_BRANCHES +: MAX_BRANCHES]
    output wire [META_TABLE_W-1:0] meta_table,
    output wire [NODE_TABLE_W-1:0] node_table
);

  `include "ool_defs.vh"

  localparam integer NB = NUM_BRANCHES;
  localparam integer ENTRY_W = 4;

  // Entry fields
  reg [SYM_W-1:0] index_reg[0:META_DEPTH-1];
  reg mode_reg[0:META_DEPTH-1];
  reg [1:0] guard_reg[0:META_DEPTH-1];
  reg [OFFSET_W-1:0] offset_reg[0:META_DEPTH-1];
  reg send_reg[0:META_DEPTH-1];
  reg live_reg[0:META_DEPTH-1];
  reg [MAX_BRANCHES-1:0] valid_reg[0:META_DEPTH-1];
  reg [MAX_BRANCHES-1:0] node_reg[0:META_DEPTH-1];
  reg cascade_reg[0:META_DEPTH-1];
  reg [MAX_BRANCHES*EXP_W-1:0] exp_reg[0:META_DEPTH-1];
  reg [MAX_BRANCHES*BLANK_CNT_W-1:0] blank_reg[0:META_DEPTH-1];
  reg [MAX_BRANCHES-1:0] impulse_reg[0:META_DEPTH-1];
  reg [EPOCH_W-1:0] epoch_reg[0:META_DEPTH-1];

  // Side state per entry
  reg tracked_reg[0:META_DEPTH-1];
  reg [NB-1:0] request_reg[0:META_DEPTH-1];
  reg [NB-1:0] decided_reg[0:META_DEPTH-1];
  reg [2:0] routed_reg[0:META_DEPTH-1];
  reg [NB-1:0] energy_ok_reg[0:META_DEPTH-1];
  reg [NB-1:0] blank_ok_reg[0:META_DEPTH-1];

  reg [SYM_W-1:0] ptr_reg;

  wire [ENTRY_W-1:0] issue_entry = issue_symbol[ENTRY_W-1:0];
  wire [ENTRY_W-1:0] stat_entry = s_stat_symbol[ENTRY_W-1:0];
  wire [ENTRY_W-1:0] bin_entry = s_bin_tag[TAG_SYMBOL_LSB+:ENTRY_W];
  wire [SYM_W-1:0] bin_symbol = s_bin_tag[TAG_SYMBOL_LSB+:SYM_W];
  wire [BRANCH_W-1:0] bin_branch = s_bin_tag[TAG_BRANCH_LSB+:BRANCH_W];
  wire [ENTRY_W-1:0] routed_entry = routed_symbol[ENTRY_W-1:0];
  wire [ENTRY_W-1:0] dec_entry = dec_symbol[ENTRY_W-1:0];
  wire [ENTRY_W-1:0] cp_entry = cp_symbol[ENTRY_W-1:0];
  wire [ENTRY_W-1:0] ptr_entry = ptr_reg[ENTRY_W-1:0];
  wire [ENTRY_W-1:0] look_entry = look_symbol[ENTRY_W-1:0];
  wire [ENTRY_W-1:0] casc_entry = casc_symbol[ENTRY_W-1:0];

  wire stat_hit;
  wire bin_hit;
  wire routed_hit;
  wire dec_hit;
  wire casc_hit;
  wire stat_energy_ok;
  wire stat_blank_ok;
  wire ptr_complete;
  wire [2:0] request_count;
  integer e;
  integer k;
  genvar g;

  // Match events against the live entry of their symbol
  assign stat_hit = s_stat_valid && live_reg[stat_entry] && (index_reg[stat_entry] == s_stat_symbol);
  assign bin_hit = s_bin_valid && s_bin_first && (s_bin_tag[TAG_KIND_LSB] == KIND_FORWARD)
      && live_reg[bin_entry] && (index_reg[bin_entry] == bin_symbol);
  assign routed_hit = routed_valid && live_reg[routed_entry] && (index_reg[routed_entry] == routed_symbol);
  assign dec_hit = dec_valid && live_reg[dec_entry] && (index_reg[dec_entry] == dec_symbol);
  assign casc_hit = casc_accepted && live_reg[casc_entry] && (index_reg[casc_entry] == casc_symbol);

  assign stat_energy_ok = s_stat_energy > {energy_floor, 16'hFFFF};
  assign stat_blank_ok = s_stat_blank <= blank_limit;

  assign cp_tracked = live_reg[cp_entry] && tracked_reg[cp_entry] && (index_reg[cp_entry] == cp_symbol);
  assign cp_energy_ok = energy_ok_reg[cp_entry][cp_branch];
  assign cp_blank_ok = blank_ok_reg[cp_entry][cp_branch];

  assign look_send = live_reg[look_entry] && send_reg[look_entry] && (index_reg[look_entry] == look_symbol);

  // Completion of the symbol under the pointer
  assign request_count = popcount(request_reg[ptr_entry]);
  assign ptr_complete = live_reg[ptr_entry] && tracked_reg[ptr_entry]
      && (index_reg[ptr_entry] == ptr_reg) && (routed_reg[ptr_entry] >= request_count)
      && (decided_reg[ptr_entry] == request_reg[ptr_entry]);

  function [2:0] popcount;
    input [NB-1:0] mask;
    integer bit_index;
    begin
      popcount = 3'd0;
      for (bit_index = 0; bit_index < NB; bit_index = bit_index + 1) begin
        popcount = popcount + {2'd0, mask[bit_index]};
      end
    end
  endfunction

  // Control fields
  always @(posedge clk) begin
    if (rst) begin
      for (e = 0; e < META_DEPTH; e = e + 1) begin
        live_reg[e]      <= 1'b0;
        send_reg[e]      <= 1'b0;
        tracked_reg[e]   <= 1'b0;
        valid_reg[e]     <= {MAX_BRANCHES{1'b0}};
        node_reg[e]      <= {MAX_BRANCHES{1'b0}};
        cascade_reg[e]   <= 1'b0;
        request_reg[e]   <= {NB{1'b0}};
        decided_reg[e]   <= {NB{1'b0}};
        routed_reg[e]    <= 3'd0;
        energy_ok_reg[e] <= {NB{1'b0}};
        blank_ok_reg[e]  <= {NB{1'b0}};
        index_reg[e]     <= {SYM_W{1'b0}};
      end
    end else begin
      if (clear) begin
        for (e = 0; e < META_DEPTH; e = e + 1) begin
          live_reg[e]    <= 1'b0;
          tracked_reg[e] <= 1'b0;
        end
      end

      if (stat_hit) begin
        energy_ok_reg[stat_entry][s_stat_branch] <= stat_energy_ok;
        blank_ok_reg[stat_entry][s_stat_branch]  <= stat_blank_ok;
      end

      if (routed_hit && routed_reg[routed_entry] != 3'd7) begin
        routed_reg[routed_entry] <= routed_reg[routed_entry] + 1'b1;
      end

      if (dec_hit) begin
        valid_reg[dec_entry][dec_branch]   <= dec_admit;
        node_reg[dec_entry][dec_branch]    <= dec_node;
        decided_reg[dec_entry][dec_branch] <= 1'b1;
      end

      if (casc_hit) begin
        cascade_reg[casc_entry] <= 1'b1;
      end

      // A new symbol takes its entry over
      if (issue_valid) begin
        index_reg[issue_entry]     <= issue_symbol;
        live_reg[issue_entry]      <= 1'b1;
        send_reg[issue_entry]      <= issue_send;
        tracked_reg[issue_entry]   <= issue_tracked;
        valid_reg[issue_entry]     <= {MAX_BRANCHES{1'b0}};
        node_reg[issue_entry]      <= {MAX_BRANCHES{1'b0}};
        cascade_reg[issue_entry]   <= 1'b0;
        request_reg[issue_entry]   <= issue_mask;
        decided_reg[issue_entry]   <= {NB{1'b0}};
        routed_reg[issue_entry]    <= 3'd0;
        energy_ok_reg[issue_entry] <= {NB{1'b0}};
        blank_ok_reg[issue_entry]  <= {NB{1'b0}};
      end
    end
  end

  // Data fields
  always @(posedge clk) begin
    if (issue_valid) begin
      mode_reg[issue_entry]    <= issue_mode;
      guard_reg[issue_entry]   <= issue_guard;
      offset_reg[issue_entry]  <= issue_offset;
      epoch_reg[issue_entry]   <= issue_epoch;
      exp_reg[issue_entry]     <= {(MAX_BRANCHES * EXP_W) {1'b0}};
      blank_reg[issue_entry]   <= {(MAX_BRANCHES * BLANK_CNT_W) {1'b0}};
      impulse_reg[issue_entry] <= {MAX_BRANCHES{1'b0}};
    end
    if (stat_hit) begin
      for (k = 0; k < MAX_BRANCHES; k = k + 1) begin
        if (s_stat_branch == k[BRANCH_W-1:0]) begin
          blank_reg[stat_entry][k*BLANK_CNT_W+:BLANK_CNT_W] <= s_stat_blank;
        end
      end
      impulse_reg[stat_entry][s_stat_branch] <= (s_stat_blank != {BLANK_CNT_W{1'b0}});
    end
    if (bin_hit) begin
      for (k = 0; k < MAX_BRANCHES; k = k + 1) begin
        if (bin_branch == k[BRANCH_W-1:0]) begin
          exp_reg[bin_entry][k*EXP_W+:EXP_W] <= s_bin_exp;
        end
      end
    end
  end

  // Completion pointer
  always @(posedge clk) begin
    if (rst) begin
      ptr_reg         <= {SYM_W{1'b0}};
      complete_valid  <= 1'b0;
      complete_symbol <= {SYM_W{1'b0}};
      complete_mask   <= {NB{1'b0}};
    end else begin
      complete_valid <= 1'b0;
      if (ptr_load) begin
        ptr_reg <= ptr_value;
      end else if (ptr_complete && !complete_valid) begin
        complete_valid  <= 1'b1;
        complete_symbol <= ptr_reg;
        complete_mask   <= valid_reg[ptr_entry][NB-1:0];
        ptr_reg         <= ptr_reg + 1'b1;
      end
    end
  end

  // Flat export, entry e at [e*META_W +: META_W]
  generate
    for (g = 0; g < META_DEPTH; g = g + 1) begin : g_export
      assign meta_table[g*META_W+META_INDEX_LSB+:SYM_W] = index_reg[g];
      assign meta_table[g*META_W+META_MODE] = mode_reg[g];
      assign meta_table[g*META_W+META_GUARD_LSB+:2] = guard_reg[g];
      assign meta_table[g*META_W+META_VALID_LSB+:MAX_BRANCHES] = valid_reg[g];
      assign meta_table[g*META_W+META_EXP_LSB+:MAX_BRANCHES*EXP_W] = exp_reg[g];
      assign meta_table[g*META_W+META_BLANK_LSB+:MAX_BRANCHES*BLANK_CNT_W] = blank_reg[g];
      assign meta_table[g*META_W+META_OFFSET_LSB+:OFFSET_W] = offset_reg[g];
      assign meta_table[g*META_W+META_PHASE_LSB+:2] = index_reg[g][1:0];
      assign meta_table[g*META_W+META_CASCADE] = cascade_reg[g];
      assign meta_table[g*META_W+META_SEND] = send_reg[g];
      assign meta_table[g*META_W+META_LIVE] = live_reg[g];
      assign meta_table[g*META_W+META_IMPULSE_LSB+:MAX_BRANCHES] = impulse_reg[g];
      assign meta_table[g*META_W+META_EPOCH_LSB+:EPOCH_W] = epoch_reg[g];
      assign node_table[g*MAX_BRANCHES+:MAX_BRANCHES] = node_reg[g];
    end
  endgenerate

endmodule
