// Symbol delay line

module ool_delay_line #(
    parameter integer NUM_BRANCHES = 4,
    parameter integer FFT_LOG2_MAX = 13
) (
    clk,
    rst,
    s_wr_valid,
    s_wr_branch,
    s_wr_symbol,
    s_wr_carrier,
    s_wr_i,
    s_wr_q,
    s_rd_valid,
    s_rd_branch,
    s_rd_symbol,
    s_rd_carrier,
    refused,
    refused_symbol,
    refused_carrier,
    m_rd_valid,
    m_rd_i,
    m_rd_q,
    m_rd_erase,
    corrected,
    uncorrectable
);

  `include "ool_defs.vh"

  localparam integer DEPTH = (FFT_LOG2_MAX > LOG2N_2K) ? CARRIERS_8K : CARRIERS_2K;
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer DATA_W = 2 * CELL_W;
  localparam integer CODE_W = DATA_W + 7;
  localparam integer RAMS = NUM_BRANCHES * SLOTS;
  localparam integer SELECT_W = BRANCH_W + SLOT_W;
  localparam integer EXTRA_STAGES = DL_READ_LATENCY - 3;
  localparam integer TAG_W = SYM_W - SLOT_W;

  input wire clk;
  input wire rst;
  input wire s_wr_valid;
  input wire [BRANCH_W-1:0] s_wr_branch;
  input wire [SYM_W-1:0] s_wr_symbol;
  input wire [CARRIER_W-1:0] s_wr_carrier;
  input wire [CELL_W-1:0] s_wr_i;
  input wire [CELL_W-1:0] s_wr_q;
  input wire s_rd_valid;
  input wire [BRANCH_W-1:0] s_rd_branch;
  input wire [SYM_W-1:0] s_rd_symbol;
  input wire [CARRIER_W-1:0] s_rd_carrier;
  output wire refused;
  output wire [SYM_W-1:0] refused_symbol;
  output wire [CARRIER_W-1:0] refused_carrier;
  output wire m_rd_valid;
  output wire [CELL_W-1:0] m_rd_i;
  output wire [CELL_W-1:0] m_rd_q;
  output wire m_rd_erase;
  output wire corrected;
  output wire uncorrectable;

  // Encode and register the write
  wire [CODE_W-1:0] wr_code;
  reg wr_valid_reg;
  reg [SELECT_W-1:0] wr_select_reg;
  reg [ADDR_W-1:0] wr_addr_reg;
  reg [CODE_W-1:0] wr_code_reg;

  ool_secded_enc u_encode (
      .data    ({s_wr_q, s_wr_i}),
      .codeword(wr_code)
  );

  always @(posedge clk) begin
    if (rst) begin
      wr_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg <= s_wr_valid;
    end
  end

  wire [SLOT_W-1:0] wr_slot = s_wr_symbol[SLOT_W-1:0];
  wire [SLOT_W-1:0] rd_slot = s_rd_symbol[SLOT_W-1:0];

  always @(posedge clk) begin
    wr_select_reg <= {s_wr_branch, wr_slot};
    wr_addr_reg   <= s_wr_carrier[ADDR_W-1:0];
    wr_code_reg   <= wr_code;
  end

  // Record the symbol that last wrote each slot
  reg [SLOTS-1:0] owner_valid_reg;
  reg [SLOTS*TAG_W-1:0] owner_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      owner_valid_reg <= {SLOTS{1'b0}};
    end else if (s_wr_valid) begin
      owner_valid_reg[wr_slot] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (s_wr_valid) begin
      owner_tag_reg[wr_slot*TAG_W+:TAG_W] <= s_wr_symbol[SYM_W-1:SLOT_W];
    end
  end

  // Serve a read only while its symbol owns the slot. A write into the slot
  // in the same cycle takes it over, so the RAM never sees both.
  wire rd_owned = owner_valid_reg[rd_slot]
      && (owner_tag_reg[rd_slot*TAG_W+:TAG_W] == s_rd_symbol[SYM_W-1:SLOT_W])
      && !(s_wr_valid && (wr_slot == rd_slot));

  // Register the read
  reg rd_valid_reg;
  reg [SELECT_W-1:0] rd_select_reg;
  reg [ADDR_W-1:0] rd_addr_reg;
  reg refused_reg;
  reg [SYM_W-1:0] refused_symbol_reg;
  reg [CARRIER_W-1:0] refused_carrier_reg;

  always @(posedge clk) begin
    if (rst) begin
      rd_valid_reg <= 1'b0;
      refused_reg  <= 1'b0;
    end else begin
      rd_valid_reg <= s_rd_valid && rd_owned;
      refused_reg  <= s_rd_valid && !rd_owned;
    end
  end

  always @(posedge clk) begin
    rd_select_reg       <= {s_rd_branch, rd_slot};
    rd_addr_reg         <= s_rd_carrier[ADDR_W-1:0];
    refused_symbol_reg  <= s_rd_symbol;
    refused_carrier_reg <= s_rd_carrier;
  end

  assign refused = refused_reg;
  assign refused_symbol = refused_symbol_reg;
  assign refused_carrier = refused_carrier_reg;

  // One single-port RAM per branch and slot
  wire [RAMS*CODE_W-1:0] ram_data;

  genvar ram;
  generate
    for (ram = 0; ram < RAMS; ram = ram + 1) begin : g_ram
      wire write_here = wr_valid_reg && (wr_select_reg == ram);
      wire read_here = rd_valid_reg && (rd_select_reg == ram);

      ool_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(CODE_W)
      ) u_ram (
          .clk  (clk),
          .en   (write_here || read_here),
          .we   (write_here),
          .addr (write_here ? wr_addr_reg : rd_addr_reg),
          .wdata(wr_code_reg),
          .rdata(ram_data[ram*CODE_W+:CODE_W])
      );
    end
  endgenerate

  // Select the returning word
  reg ret_valid_reg;
  reg [SELECT_W-1:0] ret_select_reg;
  wire [CODE_W-1:0] ret_code;

  always @(posedge clk) begin
    if (rst) begin
      ret_valid_reg <= 1'b0;
    end else begin
      ret_valid_reg <= rd_valid_reg;
    end
  end

  always @(posedge clk) begin
    ret_select_reg <= rd_select_reg;
  end

  assign ret_code = ram_data[ret_select_reg*CODE_W+:CODE_W];

  // Decode and correct
  wire [DATA_W-1:0] dec_data;
  wire dec_corrected;
  wire dec_uncorrectable;

  ool_secded_dec u_decode (
      .codeword     (ret_code),
      .data         (dec_data),
      .corrected    (dec_corrected),
      .uncorrectable(dec_uncorrectable)
  );

  reg out_valid_reg;
  reg out_corrected_reg;
  reg out_erase_reg;
  reg [DATA_W-1:0] out_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      out_corrected_reg <= 1'b0;
      out_erase_reg <= 1'b0;
    end else begin
      out_valid_reg <= ret_valid_reg;
      out_corrected_reg <= ret_valid_reg && dec_corrected;
      out_erase_reg <= ret_valid_reg && dec_uncorrectable;
    end
  end

  // An erased word reads as zero
  always @(posedge clk) begin
    if (ret_valid_reg) begin
      out_data_reg <= dec_uncorrectable ? {DATA_W{1'b0}} : dec_data;
    end
  end

  // Retime to a longer read latency
  wire [DATA_W+2:0] final_word;

  generate
    if (EXTRA_STAGES > 0) begin : g_retime
      reg [DATA_W+2:0] retime_reg[0:EXTRA_STAGES-1];
      reg [EXTRA_STAGES-1:0] retime_valid_reg;
      genvar stage;

      always @(posedge clk) begin
        if (rst) begin
          retime_valid_reg <= {EXTRA_STAGES{1'b0}};
        end else begin
          retime_valid_reg <= {retime_valid_reg, out_valid_reg};
        end
      end

      always @(posedge clk) begin
        retime_reg[0] <= {out_valid_reg, out_corrected_reg, out_erase_reg, out_data_reg};
      end

      for (stage = 1; stage < EXTRA_STAGES; stage = stage + 1) begin : g_stage
        always @(posedge clk) begin
          retime_reg[stage] <= retime_reg[stage-1];
        end
      end

      assign final_word = {
        retime_valid_reg[EXTRA_STAGES-1], retime_reg[EXTRA_STAGES-1][DATA_W+1:0]
      };
    end else begin : g_direct
      assign final_word = {out_valid_reg, out_corrected_reg, out_erase_reg, out_data_reg};
    end
  endgenerate

  assign m_rd_valid = final_word[DATA_W+2];
  assign corrected = final_word[DATA_W+2] && final_word[DATA_W+1];
  assign uncorrectable = final_word[DATA_W+2] && final_word[DATA_W];
  assign m_rd_erase = uncorrectable;
  assign {m_rd_q, m_rd_i} = final_word[DATA_W-1:0];

  // Carrier bits above the RAM depth
  generate
    if (ADDR_W < CARRIER_W) begin : g_unused_carrier
      wire unused_carrier = &{1'b0, s_wr_carrier[CARRIER_W-1:ADDR_W], s_rd_carrier[CARRIER_W-1:ADDR_W]};
    end
  endgenerate

endmodule
