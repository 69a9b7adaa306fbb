// Shadowed host tables

module ool_host_tables #(
    parameter integer FFT_LOG2_MAX = 13
) (
    input  wire                 clk,
    input  wire                 rst,
    // APB side
    input  wire [         15:0] read_address,
    output reg  [         31:0] read_data,
    output reg                  read_hit,
    input  wire                 write_enable,
    input  wire [         15:0] write_address,
    input  wire [         31:0] write_data,
    input  wire [          3:0] write_strobe,
    // Bank control
    input  wire                 activate_now,
    input  wire                 commit_deferred,
    input  wire                 symbol_boundary,
    input  wire                 pass_start,
    input  wire                 passes_running,
    output wire                 commit_pending,
    output wire                 busy,
    output wire                 count_error,
    input  wire [         10:0] lfsr_poly,
    input  wire [         10:0] lfsr_seed,
    // Active tables
    output wire [4*49*16-1:0] fir_table,
    input  wire                 cp_rd_mode,
    input  wire [          7:0] cp_rd_index,
    output reg  [         12:0] cp_rd_carrier,
    output wire [          7:0] cp_count_2k,
    output wire [          7:0] cp_count_8k,
    // Carrier map
    input  wire                 map_mode,
    output wire                 map_ready,
    input  wire [         12:0] cmap_router_addr,
    output wire [          2:0] cmap_router_data,
    input  wire [         12:0] cmap_pass_addr,
    output wire [          2:0] cmap_pass_data
);

  `include "ool_defs.vh"
  `include "ool_fir_default.vh"

  localparam integer CP_2K_SIZE = 64;
  localparam integer CP_8K_SIZE = 192;
  localparam integer TPS_2K_SIZE = 32;
  localparam integer TPS_8K_SIZE = 96;
  localparam integer FIR_WORDS = FIR_SETS * FIR_TAPS;

  localparam [15:0] ADDR_TABLE_COUNT = 16'h01C;
  localparam [15:0] BASE_CP_2K = 16'h400;
  localparam [15:0] BASE_CP_8K = 16'h500;
  localparam [15:0] BASE_TPS_2K = 16'h800;
  localparam [15:0] BASE_TPS_8K = 16'h880;
  localparam [15:0] BASE_FIR = 16'hA00;
  localparam [15:0] END_FIR = 16'hE00;

  // Shadow and active banks
  reg [CARRIER_W-1:0] cp_2k_shadow[0:CP_2K_SIZE-1];
  reg [CARRIER_W-1:0] cp_8k_shadow[0:CP_8K_SIZE-1];
  reg [CARRIER_W-1:0] tps_2k_shadow[0:TPS_2K_SIZE-1];
  reg [CARRIER_W-1:0] tps_8k_shadow[0:TPS_8K_SIZE-1];
  reg [FIR_COEF_W-1:0] fir_shadow[0:FIR_WORDS-1];
  reg [31:0] count_shadow_reg;
  reg [CARRIER_W-1:0] cp_2k_active[0:CP_2K_SIZE-1];
  reg [CARRIER_W-1:0] cp_8k_active[0:CP_8K_SIZE-1];
  reg [CARRIER_W-1:0] tps_2k_active[0:TPS_2K_SIZE-1];
  reg [CARRIER_W-1:0] tps_8k_active[0:TPS_8K_SIZE-1];
  reg [FIR_COEF_W-1:0] fir_active[0:FIR_WORDS-1];
  reg [31:0] count_active_reg;
  reg pending_reg;

  // Address decode
  wire [15:0] waddr = {write_address[15:2], 2'b00};
  wire [15:0] cp_8k_woffset = waddr - BASE_CP_8K;
  wire [15:0] tps_8k_woffset = waddr - BASE_TPS_8K;
  wire [ 7:0] cp_8k_windex = cp_8k_woffset[9:2];
  wire [ 6:0] tps_8k_windex = tps_8k_woffset[8:2];
  wire [ 1:0] fir_wset = waddr[9:8] - BASE_FIR[9:8];
  wire [ 5:0] fir_wtap = waddr[7:2];
  wire [ 7:0] fir_windex = {1'b0, fir_wset, 5'd0} + {2'd0, fir_wset, 4'd0} + {7'd0, fir_wset[0]} +
                           {6'd0, fir_wset[1], 1'b0} + {2'd0, fir_wtap};

  // Byte-masked merge of a 16-bit entry
  function [15:0] merge16;
    input [15:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    begin
      merge16[7:0]  = strobe[0] ? new_value[7:0] : old_value[7:0];
      merge16[15:8] = strobe[1] ? new_value[15:8] : old_value[15:8];
    end
  endfunction

  function [CARRIER_W-1:0] merge_carrier;
    input [CARRIER_W-1:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    reg [15:0] merged_value;
    begin
      merged_value  = merge16({3'd0, old_value}, new_value, strobe);
      merge_carrier = merged_value[CARRIER_W-1:0];
    end
  endfunction

  // Activation: copy every shadow table into its active bank
  wire activate_deferred = pending_reg & symbol_boundary;
  wire activate = activate_now | activate_deferred;
  integer index;

  always @(posedge clk) begin
    if (rst) begin
      count_shadow_reg <= 32'd0;
      count_active_reg <= 32'd0;
      for (index = 0; index < CP_2K_SIZE; index = index + 1) begin
        cp_2k_shadow[index] <= {CARRIER_W{1'b0}};
        cp_2k_active[index] <= {CARRIER_W{1'b0}};
      end
      for (index = 0; index < CP_8K_SIZE; index = index + 1) begin
        cp_8k_shadow[index] <= {CARRIER_W{1'b0}};
        cp_8k_active[index] <= {CARRIER_W{1'b0}};
      end
      for (index = 0; index < TPS_2K_SIZE; index = index + 1) begin
        tps_2k_shadow[index] <= {CARRIER_W{1'b0}};
        tps_2k_active[index] <= {CARRIER_W{1'b0}};
      end
      for (index = 0; index < TPS_8K_SIZE; index = index + 1) begin
        tps_8k_shadow[index] <= {CARRIER_W{1'b0}};
        tps_8k_active[index] <= {CARRIER_W{1'b0}};
      end
      for (index = 0; index < FIR_WORDS; index = index + 1) begin
        fir_shadow[index] <= FIR_DEFAULT[index*FIR_COEF_W+:FIR_COEF_W];
        fir_active[index] <= FIR_DEFAULT[index*FIR_COEF_W+:FIR_COEF_W];
      end
    end else begin
      if (activate) begin
        count_active_reg <= count_shadow_reg;
        for (index = 0; index < CP_2K_SIZE; index = index + 1) begin
          cp_2k_active[index] <= cp_2k_shadow[index];
        end
        for (index = 0; index < CP_8K_SIZE; index = index + 1) begin
          cp_8k_active[index] <= cp_8k_shadow[index];
        end
        for (index = 0; index < TPS_2K_SIZE; index = index + 1) begin
          tps_2k_active[index] <= tps_2k_shadow[index];
        end
        for (index = 0; index < TPS_8K_SIZE; index = index + 1) begin
          tps_8k_active[index] <= tps_8k_shadow[index];
        end
        for (index = 0; index < FIR_WORDS; index = index + 1) begin
          fir_active[index] <= fir_shadow[index];
        end
      end

      // Shadow writes
      if (write_enable) begin
        if (waddr == ADDR_TABLE_COUNT) begin
          count_shadow_reg[15:0]  <= merge16(count_shadow_reg[15:0], write_data, write_strobe);
          count_shadow_reg[31:16] <= merge16(count_shadow_reg[31:16], write_data >> 16,
                                             write_strobe >> 2);
        end else if ((waddr >= BASE_CP_2K) && (waddr < BASE_CP_8K)) begin
          cp_2k_shadow[waddr[7:2]] <= merge_carrier(cp_2k_shadow[waddr[7:2]], write_data,
                                              write_strobe);
        end else if ((waddr >= BASE_CP_8K) && (waddr < BASE_TPS_2K)) begin
          cp_8k_shadow[cp_8k_windex] <= merge_carrier(cp_8k_shadow[cp_8k_windex], write_data, write_strobe);
        end else if ((waddr >= BASE_TPS_2K) && (waddr < BASE_TPS_8K)) begin
          tps_2k_shadow[waddr[6:2]] <= merge_carrier(tps_2k_shadow[waddr[6:2]], write_data,
                                               write_strobe);
        end else if ((waddr >= BASE_TPS_8K) && (waddr < BASE_FIR)) begin
          tps_8k_shadow[tps_8k_windex] <= merge_carrier(tps_8k_shadow[tps_8k_windex], write_data, write_strobe);
        end else if ((waddr >= BASE_FIR) && (waddr < END_FIR) && ({2'd0, fir_wtap} < FIR_TAPS[7:0])) begin
          fir_shadow[fir_windex] <= merge16(fir_shadow[fir_windex], write_data, write_strobe);
        end
      end
    end
  end

  // Deferred commit waits for a symbol boundary
  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= 1'b0;
    end else if (activate_now) begin
      pending_reg <= 1'b0;
    end else if (commit_deferred) begin
      pending_reg <= 1'b1;
    end else if (activate_deferred) begin
      pending_reg <= 1'b0;
    end
  end

  assign commit_pending = pending_reg;

  // APB reads return the shadow bank
  wire [15:0] raddr = {read_address[15:2], 2'b00};
  wire [15:0] cp_8k_roffset = raddr - BASE_CP_8K;
  wire [15:0] tps_8k_roffset = raddr - BASE_TPS_8K;
  wire [ 7:0] cp_8k_rindex = cp_8k_roffset[9:2];
  wire [ 6:0] tps_8k_rindex = tps_8k_roffset[8:2];
  wire [ 1:0] fir_rset = raddr[9:8] - BASE_FIR[9:8];
  wire [ 5:0] fir_rtap = raddr[7:2];
  wire [ 7:0] fir_rindex = {1'b0, fir_rset, 5'd0} + {2'd0, fir_rset, 4'd0} + {7'd0, fir_rset[0]} +
                           {6'd0, fir_rset[1], 1'b0} + {2'd0, fir_rtap};

  always @(*) begin
    read_hit  = 1'b1;
    read_data = 32'd0;
    if (raddr == ADDR_TABLE_COUNT) begin
      read_data = count_shadow_reg;
    end else if ((raddr >= BASE_CP_2K) && (raddr < BASE_CP_8K)) begin
      read_data = {19'd0, cp_2k_shadow[raddr[7:2]]};
    end else if ((raddr >= BASE_CP_8K) && (raddr < BASE_TPS_2K)) begin
      read_data = {19'd0, cp_8k_shadow[cp_8k_rindex]};
    end else if ((raddr >= BASE_TPS_2K) && (raddr < BASE_TPS_8K)) begin
      read_data = {19'd0, tps_2k_shadow[raddr[6:2]]};
    end else if ((raddr >= BASE_TPS_8K) && (raddr < BASE_FIR)) begin
      read_data = {19'd0, tps_8k_shadow[tps_8k_rindex]};
    end else if ((raddr >= BASE_FIR) && (raddr < END_FIR) && ({2'd0, fir_rtap} < FIR_TAPS[7:0])) begin
      read_data = {{16{fir_shadow[fir_rindex][FIR_COEF_W-1]}}, fir_shadow[fir_rindex]};
    end else begin
      read_hit = 1'b0;
    end
  end

  assign busy = pending_reg;

  // Counts beyond a table's size are a configuration error
  assign count_error = (count_shadow_reg[7:0] > CP_2K_SIZE[7:0]) |
                       (count_shadow_reg[15:8] > CP_8K_SIZE[7:0]) |
                       (count_shadow_reg[23:16] > TPS_2K_SIZE[7:0]) |
                       (count_shadow_reg[31:24] > TPS_8K_SIZE[7:0]);

  assign cp_count_2k = count_active_reg[7:0];
  assign cp_count_8k = count_active_reg[15:8];

  // Flatten the active FIR sets
  genvar word;
  generate
    for (word = 0; word < FIR_WORDS; word = word + 1) begin : g_fir
      assign fir_table[word*FIR_COEF_W+:FIR_COEF_W] = fir_active[word];
    end
  endgenerate

  // Continual-pilot read port for acquisition
  always @(posedge clk) begin
    if (cp_rd_mode == MODE_8K) begin
      cp_rd_carrier <= (cp_rd_index < CP_8K_SIZE[7:0]) ? cp_8k_active[cp_rd_index] : {CARRIER_W{1'b0}};
    end else begin
      cp_rd_carrier <= cp_2k_active[cp_rd_index[5:0]];
    end
  end

  // List ports for the carrier-map builder
  wire [7:0] list_cp_index;
  wire [6:0] list_tps_index;
  reg  [CARRIER_W-1:0] list_cp_carrier;
  reg  [CARRIER_W-1:0] list_tps_carrier;
  wire list_mode;

  always @(*) begin
    if (list_mode == MODE_8K) begin
      list_cp_carrier  = (list_cp_index < CP_8K_SIZE[7:0]) ? cp_8k_active[list_cp_index]
                                                      : {CARRIER_W{1'b1}};
      list_tps_carrier = (list_tps_index < TPS_8K_SIZE[6:0]) ? tps_8k_active[list_tps_index]
                                                        : {CARRIER_W{1'b1}};
    end else begin
      list_cp_carrier  = (list_cp_index < CP_2K_SIZE[7:0]) ? cp_2k_active[list_cp_index[5:0]]
                                                      : {CARRIER_W{1'b1}};
      list_tps_carrier = (list_tps_index < TPS_2K_SIZE[6:0]) ? tps_2k_active[list_tps_index[4:0]]
                                                        : {CARRIER_W{1'b1}};
    end
  end

  // Carrier map
  ool_cmap #(
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_cmap (
      .clk             (clk),
      .rst             (rst),
      .build_now       (activate_now),
      .build_deferred  (activate_deferred),
      .symbol_boundary (symbol_boundary),
      .pass_start      (pass_start),
      .passes_running  (passes_running),
      .map_mode        (map_mode),
      .map_ready       (map_ready),
      .lfsr_poly       (lfsr_poly),
      .lfsr_seed       (lfsr_seed),
      .list_mode       (list_mode),
      .list_cp_index   (list_cp_index),
      .list_cp_carrier (list_cp_carrier),
      .list_cp_count   (list_mode ? count_active_reg[15:8] : count_active_reg[7:0]),
      .list_tps_index  (list_tps_index),
      .list_tps_carrier(list_tps_carrier),
      .list_tps_count  (list_mode ? count_active_reg[31:24] : count_active_reg[23:16]),
      .router_addr     (cmap_router_addr),
      .router_data     (cmap_router_data),
      .pass_addr       (cmap_pass_addr),
      .pass_data       (cmap_pass_data)
  );

endmodule
