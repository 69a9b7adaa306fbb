// FFT feedback delay

module ool_fft_delay #(
    parameter integer DELAY  = 4,
    parameter integer DATA_W = 36,
    parameter integer FLAG_W = 2
) (
    clk,
    rst,
    s_flags,
    s_data,
    m_flags,
    m_data
);

  localparam integer POINT_W = FLAG_W + DATA_W;
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer USE_RAM = (DELAY * POINT_W > FLOP_MAX_BITS) ? 1 : 0;

  input wire clk;
  input wire rst;
  input wire [FLAG_W-1:0] s_flags;
  input wire [DATA_W-1:0] s_data;
  output wire [FLAG_W-1:0] m_flags;
  output wire [DATA_W-1:0] m_data;

  generate
    if (USE_RAM == 0) begin : g_flops
      reg [DATA_W-1:0] data_reg[0:DELAY-1];
      reg [FLAG_W-1:0] flags_reg[0:DELAY-1];
      integer tap;

      // Shift data
      always @(posedge clk) begin
        data_reg[0] <= s_data;
        for (tap = 1; tap < DELAY; tap = tap + 1) begin
          data_reg[tap] <= data_reg[tap-1];
        end
      end

      // Shift flags
      always @(posedge clk) begin
        if (rst) begin
          for (tap = 0; tap < DELAY; tap = tap + 1) begin
            flags_reg[tap] <= {FLAG_W{1'b0}};
          end
        end else begin
          flags_reg[0] <= s_flags;
          for (tap = 1; tap < DELAY; tap = tap + 1) begin
            flags_reg[tap] <= flags_reg[tap-1];
          end
        end
      end

      assign m_flags = flags_reg[DELAY-1];
      assign m_data  = data_reg[DELAY-1];
    end else begin : g_ram
      // The RAM holds two points a word and alternates a read with a write.
      // The input and output registers take two of the cycles, so the RAM
      // itself delays by DELAY - 2.
      localparam integer RAM_DELAY = DELAY - 2;
      localparam integer DEPTH = RAM_DELAY / 2;
      localparam integer ADDR_W = $clog2(DEPTH);
      localparam integer WORD_W = 2 * POINT_W;
      localparam integer LAST_ADDR_VALUE = DEPTH - 1;
      localparam [ADDR_W-1:0] LAST_ADDR = LAST_ADDR_VALUE[ADDR_W-1:0];

      reg [POINT_W-1:0] in_reg;
      reg [POINT_W-1:0] low_reg;
      reg [WORD_W-1:0] hold_reg;
      reg [POINT_W-1:0] out_reg;
      reg phase_reg;
      reg [ADDR_W-1:0] addr_reg;
      reg filled_reg;
      wire [ADDR_W-1:0] read_addr;
      wire [WORD_W-1:0] rdata;
      wire [POINT_W-1:0] hold_point;

      // Register the input
      always @(posedge clk) begin
        in_reg[DATA_W-1:0] <= s_data;
        if (rst) begin
          in_reg[POINT_W-1:DATA_W] <= {FLAG_W{1'b0}};
        end else begin
          in_reg[POINT_W-1:DATA_W] <= s_flags;
        end
      end

      // Step the phase and word address
      always @(posedge clk) begin
        if (rst) begin
          phase_reg  <= 1'b0;
          addr_reg   <= {ADDR_W{1'b0}};
          filled_reg <= 1'b0;
        end else begin
          phase_reg <= !phase_reg;
          if (phase_reg) begin
            if (addr_reg == LAST_ADDR) begin
              addr_reg   <= {ADDR_W{1'b0}};
              filled_reg <= 1'b1;
            end else begin
              addr_reg <= addr_reg + 1'b1;
            end
          end
        end
      end

      // Pair up points
      always @(posedge clk) begin
        if (!phase_reg) begin
          low_reg <= in_reg;
        end
      end

      // Read the oldest word on even cycles, write the newest on odd ones
      assign read_addr = (addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : addr_reg + 1'b1;

      ool_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk  (clk),
          .en   (1'b1),
          .we   (phase_reg),
          .addr (phase_reg ? addr_reg : read_addr),
          .wdata({in_reg, low_reg}),
          .rdata(rdata)
      );

      // Catch read data in the cycle after the read
      always @(posedge clk) begin
        if (phase_reg) begin
          hold_reg <= rdata;
        end
      end

      // Unpack, and mask flags until every word has been written once
      assign hold_point = phase_reg ? hold_reg[WORD_W-1:POINT_W] : hold_reg[POINT_W-1:0];

      always @(posedge clk) begin
        out_reg[DATA_W-1:0] <= hold_point[DATA_W-1:0];
        if (rst || !filled_reg) begin
          out_reg[POINT_W-1:DATA_W] <= {FLAG_W{1'b0}};
        end else begin
          out_reg[POINT_W-1:DATA_W] <= hold_point[POINT_W-1:DATA_W];
        end
      end

      assign m_flags = out_reg[POINT_W-1:DATA_W];
      assign m_data  = out_reg[DATA_W-1:0];
    end
  endgenerate

endmodule
