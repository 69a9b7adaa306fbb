// Delay line checker

module ool_delay_line_checker #(
    parameter int Latency     = 3,
    parameter int NumBranches = 4,
    parameter int Depth       = 6817,
    parameter int AddrWidth   = 13
) (
    input logic                              clk,
    input logic                              rst,
    input logic                              s_wr_valid,
    input logic [                       1:0] s_wr_branch,
    input logic [                      15:0] s_wr_symbol,
    input logic [                      12:0] s_wr_carrier,
    input logic [                      15:0] s_wr_i,
    input logic [                      15:0] s_wr_q,
    input logic                              s_rd_valid,
    input logic [                       1:0] s_rd_branch,
    input logic [                      15:0] s_rd_symbol,
    input logic [                      12:0] s_rd_carrier,
    input logic                              refused,
    input logic [                      15:0] refused_symbol,
    input logic [                      12:0] refused_carrier,
    input logic                              m_rd_valid,
    input logic [                      15:0] m_rd_i,
    input logic [                      15:0] m_rd_q,
    input logic                              m_rd_erase,
    input logic                              corrected,
    input logic                              uncorrectable,
    // Watched address of every slot RAM, in proofs only
    input logic [NumBranches*8*AddrWidth-1:0] watch_addr
`ifdef FORMAL
    ,
    // Pipeline and RAM state, in proofs only
    input logic [       NumBranches*8-1:0] watch_valid,
    input logic [NumBranches*8*39-1:0]     watch_data,
    input logic                            wr_valid_reg,
    input logic [                     4:0] wr_select_reg,
    input logic [           AddrWidth-1:0] wr_addr_reg,
    input logic [                    38:0] wr_code_reg,
    input logic                            rd_valid_reg,
    input logic [                     4:0] rd_select_reg,
    input logic [           AddrWidth-1:0] rd_addr_reg,
    input logic                            ret_valid_reg,
    input logic [                     4:0] ret_select_reg,
    input logic [NumBranches*8*39-1:0]     ram_data,
    input logic [                     7:0] owner_valid_reg,
    input logic [                   8*13-1:0] owner_tag_reg
`endif
);

  // Judge nothing before the first reset
  bit started_reg = 1'b0;
  wire live = started_reg && !rst;

  always_ff @(posedge clk) begin
    if (rst) started_reg <= 1'b1;
  end

  wire [2:0] s_wr_slot = s_wr_symbol[2:0];
  wire [2:0] s_rd_slot = s_rd_symbol[2:0];
  wire write = s_wr_valid && !rst;
  wire read = s_rd_valid && !rst;
  wire collision = write && read && s_wr_slot == s_rd_slot;

  // Symbol that last wrote each slot
  logic [ 7:0] owner_known_reg;
  logic [8*16-1:0] owner_symbol_reg;

  always_ff @(posedge clk) begin
    if (!started_reg || rst) begin
      owner_known_reg <= '0;
    end else if (write) begin
      owner_known_reg[s_wr_slot] <= 1'b1;
    end
    if (write) owner_symbol_reg[s_wr_slot*16+:16] <= s_wr_symbol;
  end

  // A read is served only while its own symbol wrote the slot last, with no write into the slot in that cycle
  wire owned = owner_known_reg[s_rd_slot] && owner_symbol_reg[s_rd_slot*16+:16] == s_rd_symbol && !collision;
  wire served = read && owned;

  logic refused_expected_reg;
  logic [15:0] refused_symbol_reg;
  logic [12:0] refused_carrier_reg;

  always_ff @(posedge clk) begin
    if (rst) refused_expected_reg <= 1'b0;
    else refused_expected_reg <= read && !owned;
    refused_symbol_reg  <= s_rd_symbol;
    refused_carrier_reg <= s_rd_carrier;
  end
  wire in_range = (s_wr_branch < NumBranches || !s_wr_valid) && (s_rd_branch < NumBranches || !s_rd_valid)
      && (s_wr_carrier < Depth || !s_wr_valid) && (s_rd_carrier < Depth || !s_rd_valid);

  // Count the requests through the read latency
  logic [Latency-1:0] read_pipe;

  always_ff @(posedge clk) begin
    if (rst) read_pipe <= '0;
    else read_pipe <= {read_pipe[Latency-2:0], served};
  end

  // Choose a cell to follow, freely in proofs and at random in simulation
  logic pick;
`ifdef FORMAL
  // Left open, so that the proof script makes it a free input
  wire [AddrWidth-1:0] pick_watch = watch_addr[{s_wr_branch, s_wr_slot}*AddrWidth+:AddrWidth];
  wire pick_allowed = s_wr_carrier[AddrWidth-1:0] == pick_watch;
`else
  wire pick_allowed = 1'b1;
  always_ff @(posedge clk) pick <= ($urandom_range(0, 63) == 0);
`endif

  // Keep the last word written to the followed cell
  logic        tracking_reg;
  logic [ 1:0] tracked_branch_reg;
  logic [ 2:0] tracked_slot_reg;
  logic [12:0] tracked_carrier_reg;
  logic [31:0] tracked_word_reg;

  wire write_tracked = write && tracking_reg && s_wr_branch == tracked_branch_reg
      && s_wr_slot == tracked_slot_reg && s_wr_carrier == tracked_carrier_reg;
  wire read_tracked = served && tracking_reg && s_rd_branch == tracked_branch_reg
      && s_rd_slot == tracked_slot_reg && s_rd_carrier == tracked_carrier_reg;

  always_ff @(posedge clk) begin
    if (!started_reg) begin
      tracking_reg <= 1'b0;
    end else if (write && !tracking_reg && pick && pick_allowed) begin
      tracking_reg        <= 1'b1;
      tracked_branch_reg  <= s_wr_branch;
      tracked_slot_reg    <= s_wr_slot;
      tracked_carrier_reg <= s_wr_carrier;
      tracked_word_reg    <= {s_wr_q, s_wr_i};
    end else if (write_tracked) begin
      tracked_word_reg <= {s_wr_q, s_wr_i};
    end
  end

  // Carry the expected word beside the read
  logic [Latency-1:0] tracked_pipe;
  logic [Latency*32-1:0] expected_pipe;

  always_ff @(posedge clk) begin
    if (rst) tracked_pipe <= '0;
    else tracked_pipe <= {tracked_pipe[Latency-2:0], read_tracked};
    expected_pipe <= {expected_pipe[(Latency-1)*32-1:0], tracked_word_reg};
  end

  wire tracked_out = tracked_pipe[Latency-1];
  wire [31:0] expected_word = expected_pipe[(Latency-1)*32+:32];
  wire [31:0] read_word = {m_rd_q, m_rd_i};

`ifdef FORMAL
  // Locate the followed cell in the pipeline and the RAM, to make the proof inductive
  wire [4:0] tracked_select = {tracked_branch_reg, tracked_slot_reg};
  wire [AddrWidth-1:0] tracked_addr = tracked_carrier_reg[AddrWidth-1:0];
  wire [38:0] tracked_code;
  wire [38:0] expected_code_1;

  ool_secded_enc u_encode_tracked (
      .data    (tracked_word_reg),
      .codeword(tracked_code)
  );

  ool_secded_enc u_encode_expected (
      .data    (expected_pipe[32+:32]),
      .codeword(expected_code_1)
  );

  wire tracked_pending = wr_valid_reg && wr_select_reg == tracked_select && wr_addr_reg == tracked_addr;

  // Requests stay in range
  always_comb begin
    if (started_reg) begin
      assume (in_range);
    end
  end

  // Proof forms
  a_slot_owned :
  assert property (@(posedge clk) !live || (refused == refused_expected_reg && (!refused
                   || (refused_symbol == refused_symbol_reg && refused_carrier == refused_carrier_reg))));
  a_read_latency :
  assert property (@(posedge clk) !live || m_rd_valid == read_pipe[Latency-1]);
  a_flags_with_data :
  assert property (@(posedge clk) !live || !(corrected || uncorrectable) || m_rd_valid);
  a_flags_exclusive :
  assert property (@(posedge clk) !live || !(corrected && uncorrectable));
  a_erase_follows :
  assert property (@(posedge clk) !live || m_rd_erase == uncorrectable);
  a_tracked_word :
  assert property (@(posedge clk) !live || !tracked_out || (m_rd_valid && read_word == expected_word
                   && !m_rd_erase && !corrected));

  // Helper invariants
  a_tracked_watched :
  assert property (@(posedge clk) !started_reg || !tracking_reg || (tracked_branch_reg < NumBranches
                   && tracked_carrier_reg < Depth && watch_addr[tracked_select*AddrWidth+:AddrWidth] == tracked_addr));
  a_tracked_pending :
  assert property (@(posedge clk) !started_reg || !tracking_reg || !tracked_pending || wr_code_reg == tracked_code);
  a_tracked_stored :
  assert property (@(posedge clk) !started_reg || !tracking_reg || tracked_pending
                   || (watch_valid[tracked_select] && watch_data[tracked_select*39+:39] == tracked_code));
  a_tracked_requested :
  assert property (@(posedge clk) !started_reg || !tracked_pipe[0] || (rd_valid_reg && rd_select_reg == tracked_select
                   && rd_addr_reg == tracked_addr && expected_pipe[0+:32] == tracked_word_reg));
  a_tracked_returned :
  assert property (@(posedge clk) !started_reg || !tracked_pipe[1] || (ret_valid_reg && ret_select_reg == tracked_select
                   && ram_data[tracked_select*39+:39] == expected_code_1));
  a_ram_free :
  assert property (@(posedge clk) !started_reg || !(wr_valid_reg && rd_valid_reg && wr_select_reg == rd_select_reg));
  a_reads_followed :
  assert property (@(posedge clk) !started_reg || tracked_pipe == '0 || tracking_reg);
  a_owner_model :
  assert property (@(posedge clk) !started_reg || rst || (owner_valid_reg == owner_known_reg
                   && (!owner_known_reg[0] || owner_tag_reg[0*13+:13] == owner_symbol_reg[0*16+3+:13])
                   && (!owner_known_reg[1] || owner_tag_reg[1*13+:13] == owner_symbol_reg[1*16+3+:13])
                   && (!owner_known_reg[2] || owner_tag_reg[2*13+:13] == owner_symbol_reg[2*16+3+:13])
                   && (!owner_known_reg[3] || owner_tag_reg[3*13+:13] == owner_symbol_reg[3*16+3+:13])
                   && (!owner_known_reg[4] || owner_tag_reg[4*13+:13] == owner_symbol_reg[4*16+3+:13])
                   && (!owner_known_reg[5] || owner_tag_reg[5*13+:13] == owner_symbol_reg[5*16+3+:13])
                   && (!owner_known_reg[6] || owner_tag_reg[6*13+:13] == owner_symbol_reg[6*16+3+:13])
                   && (!owner_known_reg[7] || owner_tag_reg[7*13+:13] == owner_symbol_reg[7*16+3+:13])));
  a_owner_slots :
  assert property (@(posedge clk) !started_reg || rst
                   || ((!owner_known_reg[0] || owner_symbol_reg[0*16+:3] == 3'd0)
                   && (!owner_known_reg[1] || owner_symbol_reg[1*16+:3] == 3'd1)
                   && (!owner_known_reg[2] || owner_symbol_reg[2*16+:3] == 3'd2)
                   && (!owner_known_reg[3] || owner_symbol_reg[3*16+:3] == 3'd3)
                   && (!owner_known_reg[4] || owner_symbol_reg[4*16+:3] == 3'd4)
                   && (!owner_known_reg[5] || owner_symbol_reg[5*16+:3] == 3'd5)
                   && (!owner_known_reg[6] || owner_symbol_reg[6*16+:3] == 3'd6)
                   && (!owner_known_reg[7] || owner_symbol_reg[7*16+:3] == 3'd7)));
  a_requests_counted :
  assert property (@(posedge clk) !started_reg || (rd_valid_reg == read_pipe[0] && ret_valid_reg == read_pipe[1]));
`else
  // A read is served exactly while its symbol owns the slot, and refused otherwise
  a_slot_owned :
  assert property (@(posedge clk) disable iff (rst) refused == refused_expected_reg
      && (!refused || (refused_symbol == refused_symbol_reg && refused_carrier == refused_carrier_reg)))
  else
    $error(
        "read of slot %0d for symbol %0d: refused %0b, expected %0b",
        refused_symbol_reg[2:0],
        refused_symbol_reg,
        refused,
        refused_expected_reg
    );

  a_in_range :
  assert property (@(posedge clk) disable iff (rst) in_range)
  else $error("delay-line request beyond its branches or carriers");

  // Read data return after a fixed latency
  a_read_latency :
  assert property (@(posedge clk) disable iff (rst) m_rd_valid == read_pipe[Latency-1])
  else $error("read data out of step with the requests");

  a_flags_with_data :
  assert property (@(posedge clk) disable iff (rst) (corrected || uncorrectable) |-> m_rd_valid)
  else $error("error flag without read data");

  a_flags_exclusive :
  assert property (@(posedge clk) disable iff (rst) !(corrected && uncorrectable))
  else $error("corrected and uncorrectable together");

  a_erase_follows :
  assert property (@(posedge clk) disable iff (rst) m_rd_erase == uncorrectable)
  else $error("erase differs from uncorrectable");

  // A followed cell reads back as written. A flipped bit in the RAM model
  // is corrected, so only an erasure excuses a different word.
  a_tracked_word :
  assert property (@(posedge clk) disable iff (rst)
      tracked_out |-> m_rd_valid && (m_rd_erase || read_word == expected_word))
  else
    $error(
        "branch %0d slot %0d carrier %0d read %h, written %h",
        tracked_branch_reg,
        tracked_slot_reg,
        tracked_carrier_reg,
        read_word,
        expected_word
    );

  // Ownership events
  c_read_refused :
  cover property (@(posedge clk) disable iff (rst) refused);
  c_read_at_takeover :
  cover property (@(posedge clk) disable iff (rst) collision);

  // SECDED events
  c_secded_single :
  cover property (@(posedge clk) disable iff (rst) corrected);
  c_secded_double :
  cover property (@(posedge clk) disable iff (rst) uncorrectable);
`endif

endmodule

`ifndef FORMAL
bind ool_delay_line ool_delay_line_checker #(
    .Latency    (DL_READ_LATENCY),
    .NumBranches(NUM_BRANCHES),
    .Depth      (DEPTH),
    .AddrWidth  (ADDR_W)
) u_checker (
    .clk          (clk),
    .rst          (rst),
    .s_wr_valid   (s_wr_valid),
    .s_wr_branch  (s_wr_branch),
    .s_wr_symbol  (s_wr_symbol),
    .s_wr_carrier (s_wr_carrier),
    .s_wr_i       (s_wr_i),
    .s_wr_q       (s_wr_q),
    .s_rd_valid   (s_rd_valid),
    .s_rd_branch  (s_rd_branch),
    .s_rd_symbol  (s_rd_symbol),
    .s_rd_carrier (s_rd_carrier),
    .refused      (refused),
    .refused_symbol(refused_symbol),
    .refused_carrier(refused_carrier),
    .m_rd_valid   (m_rd_valid),
    .m_rd_i       (m_rd_i),
    .m_rd_q       (m_rd_q),
    .m_rd_erase   (m_rd_erase),
    .corrected    (corrected),
    .uncorrectable(uncorrectable),
    .watch_addr   ('0)
);
`endif
