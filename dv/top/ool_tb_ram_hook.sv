// Bit-flip hook of the 2048x39 RAM model

module ool_tb_ram_hook #(
    parameter int ADDR_BITS = 11,
    parameter int BITS = 39
) (
    input logic                 clk,
    input logic                 ce_in,
    input logic                 we_in,
    input logic [ADDR_BITS-1:0] addr_in
);
  import ool_tb_pkg::*;

  int id;
  string name;
  bit armed;

  // Register this instance under its hierarchical name
  initial begin
    name = $sformatf("%m");
    id = register_ram(name.substr(0, name.len() - 9));
  end

  // Flip the armed bits of the next word written at the armed address. The flip lands just
  // after the write, so the corrupted word is the one the delay line reads seven symbols later.
  initial
    forever begin
      wait (ram_arm_pattern != "" && text_has(ram_names[id], ram_arm_pattern));
      @(posedge clk iff ((ce_in === 1'b1 && we_in === 1'b1 &&
                          addr_in == ADDR_BITS'(ram_arm_address)) || ram_arm_pattern == ""));
      if (ram_arm_pattern == "") continue;
      #0.1;
      if (ram_arm_pattern == "") continue;
      fakeram7_2048x39.flip_bits(ADDR_BITS'(ram_arm_address), ram_arm_mask[BITS-1:0]);
      ram_flip_time.push_back($realtime);
      ram_flip_id.push_back(id);
      ram_flip_address.push_back(ram_arm_address);
      ram_flip_mask.push_back(ram_arm_mask);
      $display("ram hook: flipped %0h at address %0d of %s at %0t", ram_arm_mask[BITS-1:0],
               ram_arm_address, ram_names[id], $realtime);
      ram_arm_pattern = "";
    end

endmodule

bind fakeram7_2048x39 ool_tb_ram_hook tb_hook (
    .clk(clk),
    .ce_in(ce_in),
    .we_in(we_in),
    .addr_in(addr_in)
);
