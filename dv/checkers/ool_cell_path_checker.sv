// Delay-line ownership checker

module ool_cell_path_checker #(
    parameter int NumBranches = 4,
    parameter int Depth       = 6817
) (
    input logic        clk,
    input logic        rst,
    input logic        pass_req_valid,
    input logic        pass_req_ready,
    input logic [15:0] pass_req_symbol,
    input logic        pass_done,
    input logic        dlw_valid,
    input logic [ 1:0] dlw_branch,
    input logic [12:0] dlw_carrier,
    input logic [15:0] dlw_symbol,
    input logic        dlr_valid,
    input logic [ 1:0] dlr_branch,
    input logic [12:0] dlr_carrier,
    input logic [15:0] dlr_symbol,
    input logic        dlr_served
);

  localparam int Slots = 8;

  // Symbol held by every cell, and the pass that last read it
  int written_symbol[NumBranches][Slots][Depth];
  int read_pass[NumBranches][Depth];
  int pass_count;
  bit reading;
  bit reused;
  logic [15:0] reading_symbol;

  initial begin
    foreach (written_symbol[branch, slot, carrier]) written_symbol[branch][slot][carrier] = -1;
    foreach (read_pass[branch, carrier]) read_pass[branch][carrier] = -1;
    pass_count = 0;
    reading = 1'b0;
    reused = 1'b0;
  end

  wire [2:0] dlw_slot = dlw_symbol[2:0];
  wire [2:0] dlr_slot = dlr_symbol[2:0];
  wire [2:0] reading_slot = reading_symbol[2:0];
  wire write_in_pass = reading && dlw_valid && dlw_slot == reading_slot && dlw_symbol != reading_symbol;

  always @(posedge clk) begin
    if (rst) begin
      reading <= 1'b0;
      reused  <= 1'b0;
    end else begin
      if (pass_req_valid && pass_req_ready) begin
        reading <= 1'b1;
        reused <= 1'b0;
        reading_symbol <= pass_req_symbol;
        pass_count <= pass_count + 1;
      end else if (pass_done) begin
        reading <= 1'b0;
      end else if (write_in_pass) begin
        reused <= 1'b1;
      end
      if (dlw_valid && dlw_branch < NumBranches && dlw_carrier < Depth) begin
        written_symbol[dlw_branch][dlw_slot][dlw_carrier] <= int'(dlw_symbol);
      end
      if (dlr_valid && dlr_branch < NumBranches && dlr_carrier < Depth) begin
        a_read_in_pass :
        assert (reading && dlr_symbol == reading_symbol)
        else $error("delay-line read for symbol %0d outside the pass of symbol %0d", dlr_symbol, reading_symbol);
        a_read_own_symbol :
        assert (!dlr_served || written_symbol[dlr_branch][dlr_slot][dlr_carrier] == int'(reading_symbol))
        else
          $error(
              "pass of symbol %0d read branch %0d carrier %0d holding symbol %0d",
              reading_symbol,
              dlr_branch,
              dlr_carrier,
              written_symbol[dlr_branch][dlr_slot][dlr_carrier]
          );
        a_read_once :
        assert (read_pass[dlr_branch][dlr_carrier] != pass_count)
        else $error("pass of symbol %0d read branch %0d carrier %0d twice", reading_symbol, dlr_branch, dlr_carrier);
        read_pass[dlr_branch][dlr_carrier] <= pass_count;
      end
    end
  end

  // Once the router writes another symbol into the pass's slot, no read of the pass is served
  a_slot_owned :
  assert property (@(posedge clk) disable iff (rst) dlr_valid && (reused || write_in_pass) |-> !dlr_served)
  else $error("pass of symbol %0d served from slot %0d after symbol %0d took it", reading_symbol, reading_slot,
              dlw_symbol);

endmodule

bind ool_top ool_cell_path_checker #(
    .NumBranches(NUM_BRANCHES),
    .Depth      ((FFT_LOG2_MAX > LOG2N_2K) ? CARRIERS_8K : CARRIERS_2K)
) u_cell_path_checker (
    .clk            (clk),
    .rst            (rst),
    .pass_req_valid (pass_req_valid),
    .pass_req_ready (pass_req_ready),
    .pass_req_symbol(pass_req_symbol),
    .pass_done      (pass_done),
    .dlw_valid      (dlw_valid),
    .dlw_branch     (dlw_branch),
    .dlw_carrier    (dlw_carrier),
    .dlw_symbol     (dlw_symbol),
    .dlr_valid      (dlr_valid),
    .dlr_branch     (dlr_branch),
    .dlr_carrier    (dlr_carrier),
    .dlr_symbol     (dlr_symbol),
    .dlr_served     (u_delay_line.rd_owned)
);
