// RAM test with one read and one write port

module tb_ram_1r1w;

  localparam int Cycles = 20000;

  string test_name;
  int seed;
  int errors;
  logic clk = 1'b0;

  always #1 clk = ~clk;

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  // One instance in flops and one on register-file macros, 3 rows by 2 columns
  for (genvar g = 0; g < 2; g++) begin : g_ram
    localparam int Depth = (g == 0) ? 32 : 300;
    localparam int Width = (g == 0) ? 16 : 70;
    localparam int AddrWidth = $clog2(Depth);

    logic                 wr_en;
    logic [AddrWidth-1:0] wr_addr;
    logic [    Width-1:0] wr_data;
    logic                 rd_en;
    logic [AddrWidth-1:0] rd_addr;
    logic [    Width-1:0] rd_data;
    logic [    Width-1:0] model          [Depth];
    logic                 written        [Depth];
    logic                 compare = 1'b0;
    logic [    Width-1:0] compare_value;
    int                   reads;
    int                   collisions;

    ool_ram_1r1w #(
        .DEPTH(Depth),
        .WIDTH(Width)
    ) u_dut (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );

    // Drive random traffic; a read of the address being written expects the old word
    always @(posedge clk) begin
      if (compare) begin
        reads <= reads + 1;
        if (rd_data !== compare_value) begin
          fail($sformatf("ram %0d: read %h, expected %h", g, rd_data, compare_value));
        end
      end
      compare <= rd_en && written[rd_addr];
      compare_value <= model[rd_addr];
      if (rd_en && wr_en && rd_addr == wr_addr && written[rd_addr]) collisions <= collisions + 1;
      if (wr_en) begin
        model[wr_addr]   <= wr_data;
        written[wr_addr] <= 1'b1;
      end
    end

    task automatic run();
      for (int i = 0; i < Depth; i++) written[i] = 1'b0;
      compare = 1'b0;
      reads = 0;
      collisions = 0;
      wr_en <= 1'b0;
      rd_en <= 1'b0;
      @(posedge clk);
      for (int i = 0; i < Cycles; i++) begin
        automatic int address = $urandom_range(Depth - 1);
        wr_en <= $urandom_range(2) != 0;
        wr_addr <= AddrWidth'(address);
        wr_data <= Width'({$urandom, $urandom, $urandom});
        rd_en <= $urandom_range(3) != 0;
        rd_addr <= ($urandom_range(
            3
        ) == 0) ? AddrWidth'(address) : AddrWidth'($urandom_range(
            Depth - 1
        ));
        @(posedge clk);
      end
      wr_en <= 1'b0;
      rd_en <= 1'b0;
      repeat (2) @(posedge clk);
    endtask
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "lib_ram_1r1w";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fork
      g_ram[0].run();
      g_ram[1].run();
    join
    $display("reads checked: %0d flops (%0d same-address), %0d macros (%0d same-address)",
             g_ram[0].reads, g_ram[0].collisions, g_ram[1].reads, g_ram[1].collisions);
    if (g_ram[1].collisions < 100) fail("too few same-address reads");
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #1_000_000;
    $error("watchdog expired");
    $finish;
  end

endmodule
