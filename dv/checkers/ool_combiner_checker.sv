// Combiner checker

module ool_combiner_checker #(
    parameter int MetaBits  = 2048,
    parameter int MetaWidth = 128,
    parameter int ValidLsb  = 19,
    parameter int Latency   = 3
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
    input logic                s_dl_valid,
    input logic                s_dl_erase,
    input logic [        47:0] casc_rd_data,
    input logic                casc_rd_ok,
    input logic                admit,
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

  localparam int FlagErasure = 1;

  // Recompute admission from the ports alone
  logic [Latency-1:0] pass_valid_pipe;
  logic [Latency-1:0] valid_bit_pipe;
  logic [Latency-1:0] group_end_pipe;
  logic [Latency-1:0] use_pipe;
  logic group_start;
  logic meta_bit;
  logic expected_admit;
  logic casc_contrib;

  assign meta_bit = meta_table[s_pass_symbol[3:0]*MetaWidth+ValidLsb+s_pass_branch];

  always_ff @(posedge clk) begin
    if (rst) begin
      pass_valid_pipe <= '0;
      group_start <= 1'b1;
    end else begin
      pass_valid_pipe <= {pass_valid_pipe[Latency-2:0], s_pass_valid};
      if (pass_valid_pipe[Latency-1]) group_start <= group_end_pipe[Latency-1];
    end
    valid_bit_pipe <= {valid_bit_pipe[Latency-2:0], meta_bit};
    group_end_pipe <= {group_end_pipe[Latency-2:0], s_pass_last_branch};
    use_pipe <= {use_pipe[Latency-2:0], s_pass_use};
  end

  assign expected_admit = pass_valid_pipe[Latency-1] && use_pipe[Latency-1]
      && valid_bit_pipe[Latency-1] && s_dl_valid && !s_dl_erase;
  assign casc_contrib = pass_valid_pipe[Latency-1] && group_start && !slave && casc_rd_ok
      && (casc_rd_data[11:0] != 12'd0);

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

  a_dl_aligned :
  assert property (@(posedge clk) disable iff (rst) s_dl_valid == pass_valid_pipe[Latency-1])
  else $error("delay-line data out of step with the pass");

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
  logic group_contrib;

  always_ff @(posedge clk) begin
    if (rst) begin
      contributed.delete();
      group_contrib <= 1'b0;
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
      if (pass_valid_pipe[Latency-1]) begin
        logic now;
        now = expected_admit || casc_contrib || (!group_start && group_contrib);
        group_contrib <= now;
        if (group_end_pipe[Latency-1]) contributed.push_back(now);
      end
    end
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

endmodule

bind ool_combiner ool_combiner_checker #(
    .MetaBits (META_DEPTH * META_W),
    .MetaWidth(META_W),
    .ValidLsb (META_VALID_LSB),
    .Latency  (DL_READ_LATENCY)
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
    .s_dl_valid        (s_dl_valid),
    .s_dl_erase        (s_dl_erase),
    .casc_rd_data      (casc_rd_data),
    .casc_rd_ok        (casc_rd_ok),
    .admit             (admit),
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
