// Cascade link model

module ool_tb_casc_link #(
    parameter real SKEW_NS = 1.7,
    parameter real INPUT_DELAY_MIN_NS = 5.556,
    parameter real INPUT_DELAY_MAX_NS = 11.111
) (
    input  logic        tx_clk,
    input  logic [15:0] tx_data,
    input  logic        tx_valid,
    output logic        rx_clk,
    output logic [15:0] rx_data,
    output logic        rx_valid
);
  import ool_tb_pkg::*;
  import ool_tb_casc_pkg::*;

  localparam logic [15:0] SyncWord = 16'h47A5;
  localparam logic [31:0] CrcPoly = 32'h04C1_1DB7;
  localparam int SegmentCarriers = 256;

  // Words stay this many link cycles in the model, so that a header can still be changed
  // once the whole header has been seen
  localparam int Latency = 8;

  typedef struct {
    logic [15:0] data;
    bit start;
    longint due;
  } word_t;

  // Where in the master's input window the words change
  typedef enum int {
    TimingMid,
    TimingEarly,
    TimingLate,
    TimingAlternate,
    TimingRandom
  } link_timing_e;

  // Settings
  real slave_clk_ns = 2.777;
  link_timing_e timing = TimingMid;
  int k_active = 1705;
  int delay_words = 7500;
  int resend_gap_words = 3400;
  bit verbose = 1;
  bit mute;

  // Fault schedule by slave symbol index
  link_fault_e fault_kind[int];
  int fault_segment[int];
  int fault_word[int];
  logic [15:0] fault_mask[int];
  bit fault_applied[int];

  // Slave symbols seen on the link
  int symbol_order[$];
  real symbol_start_ns[int];
  real symbol_end_ns[int];
  int symbol_segments[int];
  int symbol_next_carrier[int];
  bit symbol_complete[int];
  shortint payload_i[longint];
  shortint payload_q[longint];
  shortint payload_den[longint];
  int last_index = -1;
  int segments_seen;

  // Output queue
  word_t queue[$];
  longint slot;
  longint words_out;
  bit out_last_valid;

  // Capture state of the segment being received
  bit in_segment;
  int word_count;
  int segment_length;
  int segment_index;
  int segment_first;
  int segment_count;
  int segment_number;
  logic [31:0] crc_in;
  logic [31:0] crc_out;
  link_fault_e action;
  bit drop_segment;
  bit flip_segment;
  bit resend_segment;
  bit recompute_crc;
  longint extra_delay;
  word_t held[$];
  word_t copy[$];
  word_t symbol_copy[$];
  int copy_index = -1;
  bit last_valid;
  real last_change_ns;
  longint early_changes;
  longint late_changes;
  longint inner_changes;

  function automatic logic [31:0] crc_step(logic [31:0] crc, logic [15:0] word);
    for (int b = 15; b >= 0; b--) begin
      logic feedback = crc[31] ^ word[b];
      crc = crc << 1;
      if (feedback) crc ^= CrcPoly;
    end
    return crc;
  endfunction

  function automatic string fault_name(link_fault_e kind);
    case (kind)
      FaultFlip: return "flip";
      FaultDelay: return "delay";
      FaultDrop: return "drop";
      FaultResendSegment: return "resend segment";
      FaultResendSymbol: return "resend symbol";
      FaultEarly: return "early index";
      FaultMisindex: return "misindex";
      default: return "none";
    endcase
  endfunction

  function automatic void arm(int index, link_fault_e kind, int segment = 0, int word = 0,
                              logic [15:0] mask = 16'h0001);
    fault_kind[index] = kind;
    fault_segment[index] = segment;
    fault_word[index] = word;
    fault_mask[index] = mask;
    fault_applied[index] = 0;
    $display("link: %s armed on slave symbol %0d (segment %0d, word %0d, mask %04h)",
             fault_name(kind), index, segment, word, mask);
  endfunction

  // Take the timing mode from its name
  function automatic void set_timing(string name);
    case (name)
      "mid": timing = TimingMid;
      "early": timing = TimingEarly;
      "late": timing = TimingLate;
      "alternate": timing = TimingAlternate;
      "random": timing = TimingRandom;
      default: tb_error($sformatf("link: unknown timing '%s'", name));
    endcase
    $display("link: master input changes %s in the window %.3f to %.3f ns after casc_rx_clk",
             name, INPUT_DELAY_MIN_NS, INPUT_DELAY_MAX_NS);
  endfunction

  // Delay from a forwarded rising edge to the change of the next word
  function automatic real change_delay(longint count);
    bit late;
    case (timing)
      TimingEarly: late = 0;
      TimingLate: late = 1;
      TimingAlternate: late = count[0];
      TimingRandom: begin
        case ($urandom_range(2, 0))
          0: late = 0;
          1: late = 1;
          default: begin
            inner_changes++;
            return INPUT_DELAY_MIN_NS +
                (INPUT_DELAY_MAX_NS - INPUT_DELAY_MIN_NS) * $urandom_range(999, 1) / 1000.0;
          end
        endcase
      end
      default: begin
        inner_changes++;
        return (INPUT_DELAY_MIN_NS + INPUT_DELAY_MAX_NS) / 2.0;
      end
    endcase
    if (late) late_changes++;
    else early_changes++;
    return late ? INPUT_DELAY_MAX_NS : INPUT_DELAY_MIN_NS;
  endfunction

  function automatic int segments_per_symbol();
    return (k_active + SegmentCarriers - 1) / SegmentCarriers;
  endfunction

  function automatic longint payload_key(int index, int carrier);
    return longint'(index) * 16384 + carrier;
  endfunction

  // Queue a word for the master, changed as the fault asks
  function automatic void send(logic [15:0] data, bit start, longint captured);
    word_t word;
    word.data = data;
    word.start = start;
    word.due = captured + Latency + extra_delay;
    if (drop_segment) return;
    queue.push_back(word);
    copy.push_back(word);
  endfunction

  // Change and forward one word of the current segment
  function automatic void forward(int position, logic [15:0] data, longint captured);
    if (flip_segment && position == fault_word[segment_index]) begin
      data ^= fault_mask[segment_index];
      fault_applied[segment_index] = 1;
      $display("link: word %0d of slave symbol %0d segment %0d flipped to %04h", position,
               segment_index, segment_number, data);
    end
    if (recompute_crc && position == 1) data = 16'(segment_index + fault_word[segment_index]);
    if (recompute_crc && position == segment_length - 2) data = ~crc_out[31:16];
    if (recompute_crc && position == segment_length - 1) data = ~crc_out[15:0];
    if (position < segment_length - 2) crc_out = crc_step(crc_out, data);
    send(data, position == 0, captured);
  endfunction

  // Decide what happens to a segment once its header is complete
  function automatic void decide();
    link_fault_e kind = FaultNone;
    if (fault_kind.exists(segment_index)) kind = fault_kind[segment_index];
    drop_segment = 0;
    flip_segment = 0;
    resend_segment = 0;
    recompute_crc = 0;
    extra_delay = 0;
    case (kind)
      FaultDrop: drop_segment = 1;
      FaultDelay: extra_delay = delay_words;
      FaultFlip: flip_segment = (segment_number == fault_segment[segment_index]);
      FaultResendSegment: resend_segment = (segment_number == fault_segment[segment_index]);
      FaultEarly, FaultMisindex: recompute_crc = 1;
      default: ;
    endcase
    if (kind != FaultNone && (drop_segment || resend_segment || recompute_crc ||
                              extra_delay != 0 || kind == FaultResendSymbol))
      fault_applied[segment_index] = 1;
    action = kind;
  endfunction

  // Check and record the slave's own word
  function automatic void take(logic [15:0] data, longint captured);
    int position = word_count;
    int carrier;
    int field;
    crc_in = (position < 4 || position < segment_length - 2) ? crc_step(crc_in, data) : crc_in;
    if (position < 4) begin
      word_t word;
      word.data = data;
      word.start = (position == 0);
      word.due = captured;
      held.push_back(word);
    end
    case (position)
      0: if (data != SyncWord) tb_error($sformatf("link: segment starts with %04h", data));
      1: segment_index = int'(data);
      2: begin
        segment_first = int'(data[12:0]);
        if (data[15:13] != 0) tb_error($sformatf("link: first carrier word %04h", data));
      end
      3: begin
        segment_count = int'(data[7:0]) + 1;
        segment_length = 4 + 3 * segment_count + 2;
        segment_number = segment_first / SegmentCarriers;
        if (segment_first + segment_count > k_active)
          tb_error($sformatf("link: segment %0d+%0d beyond %0d carriers", segment_first,
                             segment_count, k_active));
        if (segment_first == 0) begin
          if (symbol_start_ns.exists(segment_index))
            tb_error($sformatf("link: slave sends symbol %0d twice", segment_index));
          symbol_start_ns[segment_index] = $realtime;
          symbol_order.push_back(segment_index);
          symbol_segments[segment_index] = 0;
          symbol_next_carrier[segment_index] = 0;
          symbol_complete[segment_index] = 0;
          last_index = segment_index;
        end else if (!symbol_next_carrier.exists(segment_index) ||
                     symbol_next_carrier[segment_index] != segment_first)
          tb_error($sformatf("link: slave symbol %0d segment at carrier %0d out of order",
                             segment_index, segment_first));
        decide();
        foreach (held[i]) forward(i, held[i].data, held[i].due);
        held.delete();
      end
      default: begin
        if (position < segment_length - 2) begin
          carrier = segment_first + (position - 4) / 3;
          field = (position - 4) % 3;
          case (field)
            0: payload_i[payload_key(segment_index, carrier)] = shortint'(data);
            1: payload_q[payload_key(segment_index, carrier)] = shortint'(data);
            default: payload_den[payload_key(segment_index, carrier)] = shortint'(data);
          endcase
        end else if (position == segment_length - 2 && data != ~crc_in[31:16])
          tb_error($sformatf("link: slave symbol %0d segment %0d CRC high %04h, expected %04h",
                             segment_index, segment_number, data, ~crc_in[31:16]));
        else if (position == segment_length - 1 && data != ~crc_in[15:0])
          tb_error($sformatf("link: slave symbol %0d segment %0d CRC low %04h, expected %04h",
                             segment_index, segment_number, data, ~crc_in[15:0]));
      end
    endcase
    if (position >= 4) forward(position, data, captured);
    word_count++;
  endfunction

  // Close a segment when valid falls
  function automatic void close_segment(longint captured);
    if (word_count != segment_length || word_count < 6) begin
      tb_error($sformatf("link: slave segment of %0d words, header says %0d", word_count,
                         segment_length));
      held.delete();
      copy.delete();
      return;
    end
    segments_seen++;
    symbol_segments[segment_index]++;
    symbol_next_carrier[segment_index] = segment_first + segment_count;
    if (segment_first + segment_count == k_active) begin
      symbol_complete[segment_index] = 1;
      symbol_end_ns[segment_index] = $realtime;
      if (symbol_segments[segment_index] != segments_per_symbol())
        tb_error($sformatf("link: slave symbol %0d in %0d segments, expected %0d",
                           segment_index, symbol_segments[segment_index],
                           segments_per_symbol()));
      if (verbose)
        $display("link: slave symbol %0d sent in %.1f us%s", segment_index,
                 (symbol_end_ns[segment_index] - symbol_start_ns[segment_index]) / 1000.0,
                 action == FaultNone ? "" : {", ", fault_name(action)});
    end

    // Repeat a segment right behind itself
    if (resend_segment) begin
      foreach (copy[i]) begin
        word_t word = copy[i];
        word.due = captured + Latency + 2 + i;
        queue.push_back(word);
      end
      $display("link: slave symbol %0d segment %0d sent again", segment_index, segment_number);
    end

    // Keep a whole symbol and send it again well after the master used it
    if (action == FaultResendSymbol) begin
      if (copy_index != segment_index) symbol_copy.delete();
      copy_index = segment_index;
      foreach (copy[i]) symbol_copy.push_back(copy[i]);
      if (symbol_complete[segment_index]) begin
        foreach (symbol_copy[i]) begin
          word_t word = symbol_copy[i];
          word.due = captured + Latency + resend_gap_words + i;
          queue.push_back(word);
        end
        $display("link: slave symbol %0d sent again, %0d words later", segment_index,
                 resend_gap_words);
        symbol_copy.delete();
        copy_index = -1;
      end
    end
    copy.delete();
  endfunction

  // Forget a segment that a slave reset cut short, and forward nothing more of it
  function automatic void abort_segment();
    if (!in_segment) return;
    $display("link: slave symbol %0d segment %0d cut after %0d words", segment_index,
             segment_number, word_count);
    foreach (held[i]) begin
      word_t word = held[i];
      word.due += Latency;
      if (!drop_segment) queue.push_back(word);
    end
    held.delete();
    copy.delete();
    in_segment = 0;
    last_valid = 0;
  endfunction

  // Forget the slave's symbols, whose indices a slave reset may use again
  function automatic void forget();
    symbol_order.delete();
    symbol_start_ns.delete();
    symbol_end_ns.delete();
    symbol_segments.delete();
    symbol_next_carrier.delete();
    symbol_complete.delete();
    payload_i.delete();
    payload_q.delete();
    payload_den.delete();
    last_index = -1;
  endfunction

  // Forwarded clock and data
  assign #(SKEW_NS) rx_clk = tx_clk;

  // Slave words change half-way between forwarded edges
  always @(tx_data or tx_valid) last_change_ns = $realtime;

  // Capture the slave's words
  initial begin
    rx_data = '0;
    rx_valid = 0;
  end

  always @(posedge tx_clk) begin
    slot <= slot + 1;

    // Take nothing while the slave is being reset
    if (mute) begin
      last_valid = (tx_valid === 1'b1);
      in_segment = 0;
    end else begin
      if (tx_valid === 1'b1 && $realtime - last_change_ns < 2.0 * slave_clk_ns)
        tb_error($sformatf("link: casc_tx_data changed %.2f ns before the forwarded edge",
                           $realtime - last_change_ns));
      if (tx_valid === 1'b1) begin
        if (!last_valid) begin
          in_segment = 1;
          word_count = 0;
          segment_length = 6;
          crc_in = 32'hFFFF_FFFF;
          crc_out = 32'hFFFF_FFFF;
          held.delete();
          copy.delete();
          drop_segment = 0;
          flip_segment = 0;
          resend_segment = 0;
          recompute_crc = 0;
          extra_delay = 0;
          action = FaultNone;
        end
        if ($isunknown(tx_data)) tb_error("link: unknown casc_tx_data while valid");
        take(tx_data, slot);
      end else if (last_valid) begin
        in_segment = 0;
        close_segment(slot);
      end
      last_valid = (tx_valid === 1'b1);
    end
  end

  // Send to the master, one word per forwarded cycle, with an idle word between segments.
  // Each word changes at a delay after the forwarded edge that lies inside the input window
  // of the constraints, so the master's pins see the window's edges and not only its middle.
  always @(posedge rx_clk) begin
    real delay;
    delay = change_delay(slot);
    if (queue.size() != 0 && queue[0].due <= slot && !(queue[0].start && out_last_valid))
    begin
      automatic word_t word = queue.pop_front();
      rx_data <= #(delay) word.data;
      rx_valid <= #(delay) 1'b1;
      out_last_valid = 1;
      words_out++;
    end else begin
      rx_data <= #(delay) '0;
      rx_valid <= #(delay) 1'b0;
      out_last_valid = 0;
    end
  end

endmodule
