// Cascade testbench classes

package ool_tb_casc_pkg;
  import ool_tb_pkg::*;

  localparam int RegCount16 = 'h110;
  localparam logic [31:0] CtrlSlave = 32'h100;
  localparam logic [31:0] CtrlCascEn = 32'h200;

  // Faults of the link model
  typedef enum int {
    FaultNone,
    FaultFlip,
    FaultDelay,
    FaultDrop,
    FaultResendSegment,
    FaultResendSymbol,
    FaultEarly,
    FaultMisindex
  } link_fault_e;

  // Case with the second chip's antennas
  class ool_casc_case extends ool_case;
    string slave_adc;
    real model_mer_eight;
    bit have_model_eight;

    function automatic bit file_exists(string path);
      int fd = $fopen(path, "r");
      if (fd == 0) return 0;
      $fclose(fd);
      return 1;
    endfunction

    // Read the master's case and find the slave's antenna file
    function automatic bit load_cascade(string root, string name, string slave_file);
      void'(load(root, name));
      if (slave_file != "") begin
        slave_adc = {folder, "/", slave_file};
        if (!file_exists(slave_adc))
          tb_error($sformatf("case has no slave antennas: %s", slave_adc));
      end
      // The model combines every branch of the case, both chips' when it has eight
      have_model_eight = have_model && branches == 8;
      model_mer_eight = model_mer;
      if (have_model_eight)
        $display("case: model MER over both chips %.2f dB", model_mer_eight);
      return error_count == 0;
    endfunction
  endclass

  // Scoreboard that expects the CASCADE flag and counts it per symbol
  class ool_casc_scoreboard extends ool_scoreboard;
    int cascade_cells;
    int done_cascade[$];
    int own_dump_fd;

    function new(ool_case tc, string dump_path);
      super.new(tc, dump_path);
      own_dump_fd = dump_fd;
      dump_fd = 0;
    endfunction

    // Take the CASCADE bit before the base class, whose own check forbids it
    function automatic void beat(longint cycle, logic [63:0] data, logic last,
                                 logic [17:0] user);
      int done_before = done_index.size();
      if (!in_symbol || int'(user[15:0]) != symbol_index) cascade_cells = 0;
      if (data[63] === 1'b1) cascade_cells++;
      if (own_dump_fd != 0 && !$isunknown({data, user}))
        $fdisplay(own_dump_fd, "%0d %0d %0d %0d %0d %0d", user[15:0], data[60:48],
                  $signed(data[15:0]), $signed(data[31:16]), data[47:32], data[63:61]);
      super.beat(cycle, {1'b0, data[62:0]}, last, user);
      if (done_index.size() != done_before) begin
        done_cascade.push_back(cascade_cells);
        cascade_cells = 0;
      end
    endfunction

    // Cells of a completed symbol
    function automatic int cells(int done);
      return done_count[done];
    endfunction

    function automatic void close();
      super.close();
      if (own_dump_fd != 0) $fclose(own_dump_fd);
      own_dump_fd = 0;
    endfunction
  endclass

  // FEC sink feeding the cascade scoreboard
  class ool_casc_sink extends ool_fec_sink;
    ool_casc_scoreboard csb;

    function new(virtual ool_axis_if vif, ool_casc_scoreboard csb);
      super.new(vif, csb);
      this.csb = csb;
    endfunction

    task automatic run();
      bit ready;
      vif.tready <= 0;
      forever begin
        @(posedge vif.clk);
        cycle++;
        if (vif.tvalid === 1'b1 && vif.tready === 1'b1)
          csb.beat(cycle, vif.tdata, vif.tlast, vif.tuser);
        else if (vif.tvalid === 1'b1) stalled_cycles++;
        if (starve) ready = 0;
        else if (ready_permille >= 1000) ready = 1;
        else ready = ($urandom_range(999, 0) < ready_permille);
        vif.tready <= ready;
      end
    endtask
  endclass

endpackage
