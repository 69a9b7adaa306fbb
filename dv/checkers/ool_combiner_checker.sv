// Combiner checker

module ool_combiner_checker #(
    parameter int MetaBits    = 2112,
    parameter int MetaWidth   = 132,
    parameter int ValidLsb    = 19,
    parameter int ImpulseLsb  = 124,
    parameter int Latency     = 3,
    parameter int NumBranches = 4
) (
    input logic                clk,
    input logic                rst,
    input logic                slave,
    input logic [MetaBits-1:0] meta_table,
    input logic                s_pass_valid,
    input logic [        15:0] s_pass_symbol,
    input logic [        12:0] s_pass_carrier,
    input logic [         1:0] s_pass_branch,
    input logic                s_pass_use,
    input logic                s_pass_last_branch,
    input logic                s_pass_last,
    input logic                s_dl_valid,
    input logic                s_dl_erase,
    input logic [        47:0] casc_rd_data,
    input logic                casc_rd_ok,
    input logic                admit,
    input logic [       175:0] term_operands,
    input logic [        47:0] casc_entry,
    input logic                m_cell_valid,
    input logic [        15:0] m_cell_csi,
    input logic [        12:0] m_cell_carrier,
    input logic [         2:0] m_cell_flags,
    input logic [        15:0] m_cell_symbol,
    input logic                m_cell_first,
    input logic                m_cell_last,
    input logic                m_sum_valid,
    input logic [        15:0] m_sum_den
);

  localparam int FlagImpulse = 0;
  localparam int FlagErasure = 1;
  localparam int FlagCascade = 2;

  // Cycles from the aligned beat of a carrier's last branch to its cell
  localparam int CellLatency = 22;

  // Judge nothing before the first reset
  bit started_reg = 1'b0;
  wire live = started_reg && !rst;

  always_ff @(posedge clk) begin
    if (rst) started_reg <= 1'b1;
  end

  // Recompute admission from the ports alone
  logic [Latency-1:0] pass_valid_pipe;
  logic [Latency-1:0] valid_bit_pipe;
  logic [Latency-1:0] impulse_bit_pipe;
  logic [Latency-1:0] group_end_pipe;
  logic [Latency-1:0] last_pipe;
  logic [Latency-1:0] use_pipe;
  logic group_start;
  logic meta_bit;
  logic impulse_bit;
  logic expected_admit;
  logic expected_casc_add;
  logic casc_contrib;

  // Shift rather than index, so that the proof sees no undefined bits
  wire [15:0] meta_entry = 16'(s_pass_symbol[3:0]) * 16'(MetaWidth);
  wire [MetaBits-1:0] valid_shifted = meta_table >> (meta_entry + 16'(ValidLsb) + 16'(s_pass_branch));
  wire [MetaBits-1:0] impulse_shifted = meta_table >> (meta_entry + 16'(ImpulseLsb) + 16'(s_pass_branch));

  assign meta_bit = s_pass_branch < NumBranches && valid_shifted[0];
  assign impulse_bit = impulse_shifted[0];

  always_ff @(posedge clk) begin
    if (rst) begin
      pass_valid_pipe <= '0;
      group_start <= 1'b1;
    end else begin
      pass_valid_pipe <= {pass_valid_pipe[Latency-2:0], s_pass_valid};
      if (pass_valid_pipe[Latency-1]) group_start <= group_end_pipe[Latency-1];
    end
    valid_bit_pipe <= {valid_bit_pipe[Latency-2:0], meta_bit};
    impulse_bit_pipe <= {impulse_bit_pipe[Latency-2:0], impulse_bit};
    group_end_pipe <= {group_end_pipe[Latency-2:0], s_pass_last_branch};
    last_pipe <= {last_pipe[Latency-2:0], s_pass_last};
    use_pipe <= {use_pipe[Latency-2:0], s_pass_use};
  end

  wire beat = pass_valid_pipe[Latency-1];
  wire group_end = beat && group_end_pipe[Latency-1];

  assign expected_admit = beat && use_pipe[Latency-1] && valid_bit_pipe[Latency-1] && s_dl_valid && !s_dl_erase;
  assign expected_casc_add = beat && group_start && !slave && casc_rd_ok;
  assign casc_contrib = expected_casc_add && (casc_rd_data[11:0] != 12'd0);

  // Collect the carrier's admissions and flags
  logic       group_contrib;
  logic       group_impulse;
  logic       group_cascade;
  logic [2:0] group_count;

  wire        now_contrib = expected_admit || casc_contrib || (!group_start && group_contrib);
  wire        now_impulse = (expected_admit && impulse_bit_pipe[Latency-1]) || (!group_start && group_impulse);
  wire        now_cascade = expected_casc_add || (!group_start && group_cascade);
  wire [2:0]  now_count = (group_start ? 3'd0 : group_count) + 3'(expected_admit);

  always_ff @(posedge clk) begin
    if (beat) begin
      group_contrib <= now_contrib;
      group_impulse <= now_impulse;
      group_cascade <= now_cascade;
      group_count   <= now_count;
    end
  end

  // Expect each carrier's cell a fixed time after its last beat
  logic [CellLatency-1:0] cell_pipe;
  logic [CellLatency*4-1:0] cell_flags_pipe;

  always_ff @(posedge clk) begin
    if (rst) cell_pipe <= '0;
    else cell_pipe <= {cell_pipe[CellLatency-2:0], group_end && !slave};
    cell_flags_pipe <= {
      cell_flags_pipe[(CellLatency-1)*4-1:0], last_pipe[Latency-1], now_cascade, !now_contrib, now_impulse
    };
  end

  wire expected_cell = cell_pipe[CellLatency-1];
  wire [3:0] expected_flags = cell_flags_pipe[(CellLatency-1)*4+:4];

  // Operands of the terms and the cascade entry one cycle after admission
  logic live_reg = 1'b0;
  logic admitted_reg;
  logic casc_added_reg;
  logic [47:0] casc_data_reg;

  always_ff @(posedge clk) begin
    live_reg       <= live;
    admitted_reg   <= expected_admit;
    casc_added_reg <= expected_casc_add;
    casc_data_reg  <= casc_rd_data;
  end

  // Cells leave in carrier order within a symbol
  logic open_symbol;
  logic [12:0] previous_carrier;
  logic [15:0] previous_symbol;

  always_ff @(posedge clk) begin
    if (rst) begin
      open_symbol <= 1'b0;
    end else if (m_cell_valid) begin
      open_symbol <= !m_cell_last;
      previous_carrier <= m_cell_carrier;
      previous_symbol <= m_cell_symbol;
    end
  end

`ifdef FORMAL
  // A build is either master or slave
  logic slave_reg;

  always_ff @(posedge clk) slave_reg <= slave;

  always_comb begin
    if (started_reg) assume (slave == slave_reg);
    if (live) assume (!s_dl_valid || beat);
  end

  // Proof forms
`ifdef CELL_VALID_PROOF
  a_cell_expected :
  assert property (@(posedge clk) !live || m_cell_valid == expected_cell);
`else
  a_admit_exact :
  assert property (@(posedge clk) !live || admit == expected_admit);
  a_unadmitted_zero :
  assert property (@(posedge clk) !live_reg || admitted_reg || term_operands == '0);
  a_cascade_zero :
  assert property (@(posedge clk) !live_reg || casc_added_reg || casc_entry == '0);
  a_cascade_entry :
  assert property (@(posedge clk) !live_reg || !casc_added_reg || casc_entry == casc_data_reg);
`ifdef CELL_FLAGS_PROOF
  a_cell_flags :
  assert property (@(posedge clk) !live || !expected_cell || {m_cell_last, m_cell_flags[FlagCascade],
                   m_cell_flags[FlagErasure], m_cell_flags[FlagImpulse]} == expected_flags);
`else
  a_first_marks_start :
  assert property (@(posedge clk) !live || !m_cell_valid || m_cell_first == !open_symbol);
  a_slave_silent :
  assert property (@(posedge clk) !live || !slave || !m_cell_valid);
`endif
`endif
`else
  // Exactly the valid branches are admitted
  a_admit_exact :
  assert property (@(posedge clk) disable iff (rst) admit == expected_admit)
  else
    $error(
        "combiner admitted %0d where the metadata and read gave %0d",
        $sampled(
            admit
        ),
        $sampled(
            expected_admit
        )
    );

  // Read data come only for a beat of the pass, after the read latency
  a_dl_aligned :
  assert property (@(posedge clk) disable iff (rst) s_dl_valid |-> beat)
  else $error("delay-line data out of step with the pass");

  // A branch that is not admitted adds nothing, and the cascade entry only when accepted
  a_unadmitted_zero :
  assert property (@(posedge clk) disable iff (rst) !expected_admit |=> term_operands == '0)
  else $error("operands of a branch that was not admitted reached the multipliers");

  a_cascade_zero :
  assert property (@(posedge clk) disable iff (rst) !expected_casc_add |=> casc_entry == '0)
  else $error("cascade entry used without casc_rd_ok on the carrier's first beat");

  a_cascade_entry :
  assert property (@(posedge clk) disable iff (rst) expected_casc_add |=> casc_entry == $past(
      casc_rd_data
  ))
  else $error("accepted cascade entry not taken as read");

  a_cell_expected :
  assert property (@(posedge clk) disable iff (rst) m_cell_valid == expected_cell)
  else $error("cell valid %0d where a carrier's end gave %0d", m_cell_valid, expected_cell);

  a_cell_flags :
  assert property (@(posedge clk) disable iff (rst) expected_cell |-> {
      m_cell_last, m_cell_flags[FlagCascade], m_cell_flags[FlagErasure], m_cell_flags[FlagImpulse]
  } == expected_flags)
  else
    $error(
        "carrier %0d: last and flags %b, expected %b",
        m_cell_carrier,
        {
          m_cell_last, m_cell_flags[FlagCascade], m_cell_flags[FlagErasure], m_cell_flags[FlagImpulse]
        },
        expected_flags
    );

  // Every carrier's beats start at branch 0
  a_group_branch :
  assert property (@(posedge clk) disable iff (rst)
      s_pass_valid && s_pass_branch != 2'd0 |-> !$past(
      s_pass_last_branch, 1
  ) || !$past(
      s_pass_valid
  ))
  else $error("a carrier does not start at branch 0");

  // Keep each carrier's contribution until its cell leaves
  bit contributed[$];

  always_ff @(posedge clk) begin
    if (rst) begin
      contributed.delete();
    end else begin
      if (m_cell_valid || m_sum_valid) begin
        bit expected;
        if (contributed.size() == 0) begin
          $error("a cell left without a carrier behind it");
        end else begin
          expected = contributed.pop_front();
          if (m_cell_valid) begin
            a_csi_zero :
            assert ((m_cell_csi == 16'd0) == !expected)
            else
              $error(
                  "CSI %0d on carrier %0d, contribution %0d", m_cell_csi, m_cell_carrier, expected
              );
            a_erasure :
            assert (m_cell_flags[FlagErasure] == !expected)
            else
              $error(
                  "ERASURE %0d on carrier %0d, contribution %0d",
                  m_cell_flags[FlagErasure],
                  m_cell_carrier,
                  expected
              );
          end
          if (m_sum_valid) begin
            a_sum_zero :
            assert (expected || m_sum_den == 16'd0)
            else $error("slave sum without a contribution");
          end
        end
      end
      if (group_end) contributed.push_back(now_contrib);
    end
  end

  a_first_marks_start :
  assert property (@(posedge clk) disable iff (rst) m_cell_valid |-> m_cell_first == !open_symbol)
  else $error("first flag wrong on carrier %0d", m_cell_carrier);

  a_carrier_order :
  assert property (@(posedge clk) disable iff (rst)
      m_cell_valid && open_symbol |-> m_cell_carrier > previous_carrier
      && m_cell_symbol == previous_symbol)
  else $error("carrier %0d after %0d", m_cell_carrier, previous_carrier);

  a_slave_silent :
  assert property (@(posedge clk) disable iff (rst) slave |-> !m_cell_valid)
  else $error("a cell left in slave mode");

  // Carriers by number of admitted branches, alone and with the cascade term
  c_branches_0 :
  cover property (@(posedge clk) disable iff (rst) group_end && now_count == 3'd0 && !now_cascade);
  c_branches_1 :
  cover property (@(posedge clk) disable iff (rst) group_end && now_count == 3'd1 && !now_cascade);
  c_branches_2 :
  cover property (@(posedge clk) disable iff (rst) group_end && now_count == 3'd2 && !now_cascade);
  c_branches_3 :
  cover property (@(posedge clk) disable iff (rst) group_end && now_count == 3'd3 && !now_cascade);
  c_branches_4 :
  cover property (@(posedge clk) disable iff (rst) group_end && now_count == 3'd4 && !now_cascade);
  c_branches_0_cascade :
  cover property (@(posedge clk) disable iff (rst) group_end && now_count == 3'd0 && now_cascade);
  c_branches_1_cascade :
  cover property (@(posedge clk) disable iff (rst) group_end && now_count == 3'd1 && now_cascade);
  c_branches_2_cascade :
  cover property (@(posedge clk) disable iff (rst) group_end && now_count == 3'd2 && now_cascade);
  c_branches_3_cascade :
  cover property (@(posedge clk) disable iff (rst) group_end && now_count == 3'd3 && now_cascade);
  c_branches_4_cascade :
  cover property (@(posedge clk) disable iff (rst) group_end && now_count == 3'd4 && now_cascade);
`endif

endmodule

bind ool_combiner ool_combiner_checker #(
    .MetaBits   (META_DEPTH * META_W),
    .MetaWidth  (META_W),
    .ValidLsb   (META_VALID_LSB),
    .ImpulseLsb (META_IMPULSE_LSB),
    .Latency    (DL_READ_LATENCY),
    .NumBranches(NUM_BRANCHES)
) u_checker (
    .clk               (clk),
    .rst               (rst),
    .slave             (slave),
    .meta_table        (meta_table),
    .s_pass_valid      (s_pass_valid),
    .s_pass_symbol     (s_pass_symbol),
    .s_pass_carrier    (s_pass_carrier),
    .s_pass_branch     (s_pass_branch),
    .s_pass_use        (s_pass_use),
    .s_pass_last_branch(s_pass_last_branch),
    .s_pass_last       (s_pass_last),
    .s_dl_valid        (s_dl_valid),
    .s_dl_erase        (s_dl_erase),
    .casc_rd_data      (casc_rd_data),
    .casc_rd_ok        (casc_rd_ok),
    .admit             (admit),
    .term_operands     ({
      u_terms.op_mantissa_reg,
      u_terms.op_ii_h_reg,
      u_terms.op_ii_y_reg,
      u_terms.op_qq_h_reg,
      u_terms.op_qq_y_reg,
      u_terms.op_iq_h_reg,
      u_terms.op_iq_y_reg,
      u_terms.op_qi_h_reg,
      u_terms.op_qi_y_reg,
      u_terms.op_hi_h_reg,
      u_terms.op_hq_h_reg
    }),
    .casc_entry        (u_block.entry_reg),
    .m_cell_valid      (m_cell_valid),
    .m_cell_csi        (m_cell_csi),
    .m_cell_carrier    (m_cell_carrier),
    .m_cell_flags      (m_cell_flags),
    .m_cell_symbol     (m_cell_symbol),
    .m_cell_first      (m_cell_first),
    .m_cell_last       (m_cell_last),
    .m_sum_valid       (m_sum_valid),
    .m_sum_den         (m_sum_den)
);
