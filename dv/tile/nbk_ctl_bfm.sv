`timescale 1ps / 1ps

// Controller end of one serial link: 8b10b transmitter and receiver
module nbk_ctl_bfm #(
  parameter string NAME = "ctl",
  parameter int TX_OFFSET = 0,
  parameter bit PASSIVE = 0
) (
  input  logic clk,
  input  logic link_rx,
  output logic link_tx
);
  import nbk_tile_pkg::*;

  localparam int PROBE_OUTSTANDING_CYCLES = 4096;

  typedef struct {
    logic [7:0] data;
    bit k;
  } char_t;

  // Transmit requests
  logic [1:0] tx_kind_q [$];
  logic [63:0] tx_bits_q [$];
  bit sync_pending = 0;
  logic [15:0] sync_correction;
  logic [6:0] sync_sequence;
  longint sync_commit = -1;
  bit trig_pending = 0;
  logic [6:0] trig_id;
  longint trig_moment;
  longint trig_commit = -1;
  logic [15:0] trig_age;
  bit probe_pending = 0;
  longint probe_commit = -1;
  bit reply_pending = 0;
  longint reply_probe_arrival;
  logic [6:0] reply_probe_drift;
  bit reply_probe_stale;
  bit flow_pending = 1;
  bit own_xoff = 0;
  bit reply_enable = 1;
  bit verbose = 0;

  // A far end that ignores XOFF keeps starting packets, and counts those it
  // started while the chip's last flow state was XOFF
  bit ignore_xoff = 0;
  int packets_past_xoff = 0;

  // A passive end only listens, and only while rx_active is set
  bit rx_active = !PASSIVE;

  // Transmit state
  bit tx_rd = 0;
  char_t group_chars [$];
  char_t packet_chars [$];
  logic [9:0] tx_shift = '0;
  int tx_bit = 0;
  int chars_since_flow = 0;
  bit far_xon = 1;
  bit far_xon_next = 1;
  int packets_sent = 0;
  int kchars_sent = 0;

  // Planned flip in the transmitted code: one bit of a data character of a
  // packet (or of a field group) from index flip_char on, of class flip_class
  int flip_class = -1;
  bit flip_in_group = 0;
  int flip_char = 0;
  int flips_done = 0;
  int tx_role = 0;
  int tx_role_index = 0;
  logic [9:0] tx_prev_code = '0;

  // Receive picker
  logic rx_prev = 1'b0;
  logic rx_prev_quiet = 1'b0;
  bit rx_placed = 0;
  int rx_since = 0;
  longint bit_edge = 0;
  int drift = 0;
  int picker_jumps = 0;
  int quiet_cycles = 0;
  int lock_losses = 0;

  // Receive word alignment and decode
  logic [9:0] rx_shift = '0;
  longint rx_bit_edges [10];
  int rx_bit_drift [10];
  bit rx_aligned = 0;
  int rx_bit_count = 0;
  int rx_commas = 0;
  bit rx_locked = 0;
  bit rx_rd = 0;
  bit rx_rd_from_comma = 0;
  int rx_old_left = 0;

  // A monitor of a chip's receiver locks and loses lock by LOCK_CFG. The
  // controller locks on two commas and loses lock only on a dead line.
  bit chip_lock = 0;
  logic [31:0] lock_cfg = NBK_RST_LOCK_CFG;
  longint rx_char_index = 0;
  bit window_open = 0;
  longint window_start = 0;
  int window_errors = 0;

  // Receive framing
  bit in_packet = 0;
  logic [1:0] packet_kind;
  logic [63:0] packet_bits;
  int packet_bytes = 0;
  longint packet_edge;
  bit in_group = 0;
  logic [7:0] group_k;
  logic [7:0] group_field [4];
  int group_count = 0;
  longint group_edge;
  int group_drift;

  // Receive results and counters
  rx_packet_t rx_q [$];
  int code_errors = 0;
  int disp_errors = 0;
  int crc_errors = 0;
  int field_errors = 0;
  int aborts = 0;
  int realigns = 0;
  int stray_chars = 0;
  int packets_received = 0;
  int sops_received = 0;
  int kgroups_received = 0;
  bit probe_reply_seen = 0;
  longint probe_reply_edge;
  logic [15:0] probe_reply_turnaround;
  logic [6:0] probe_reply_far;
  int probe_reply_own;
  int far_probes = 0;

  // Probed delay of this end, kept as the chip keeps DELAY
  bit probe_outstanding = 0;
  bit stale = 0;
  bit delay_valid = 0;
  int delay_value = 0;
  bit delay_asym = 0;
  int stale_probes = 0;

  // Every character decoded, locked or not, while logging is on. A character
  // still in progress when a comma moves the alignment is decoded at the old
  // alignment, after the comma's own character, and is marked so.
  typedef struct {
    longint when;      // arrival edge of its first bit
    logic [7:0] data;
    bit k;
    bit code_err;
    bit old_alignment;
  } char_log_t;

  bit char_log_on = 0;
  char_log_t char_log [$];
  longint last_char_edge = -1;

  event sync_committed;
  event trig_committed;
  event probe_committed;
  event probe_replied;
  event reply_committed;

  // -------------------------------------------------------------------
  // Transmitter
  // -------------------------------------------------------------------

  function automatic char_t next_char(longint when);
    char_t c;
    logic [15:0] value;
    logic [6:0] id;
    logic [7:0] d2;
    logic [7:0] kbyte;

    tx_role = 0;
    if (group_chars.size() > 0) begin
      tx_role = 2;
      tx_role_index = NBK_FIELD_CHARS - group_chars.size();
      return group_chars.pop_front();
    end

    if (sync_pending || trig_pending || reply_pending) begin
      if (sync_pending) begin
        kbyte = NBK_K_SYNC;
        value = sync_correction;
        id = sync_sequence;
        sync_pending = 0;
        sync_commit = when;
        ->sync_committed;
      end else if (trig_pending) begin
        kbyte = NBK_K_TRIG;
        value = (when - trig_moment > 64'(NBK_AGE_MAX)) ? NBK_AGE_MAX : 16'(when - trig_moment);
        id = trig_id;
        trig_age = value;
        trig_pending = 0;
        trig_commit = when;
        ->trig_committed;
      end else begin
        if (flow_pending) return flow_char();
        kbyte = NBK_K_PROBE_REPLY;
        value = {reply_probe_stale, 15'(when - reply_probe_arrival)};
        id = reply_probe_drift;
        reply_pending = 0;
        ->reply_committed;
      end
      d2 = {own_xoff, id};
      group_chars.push_back('{data: value[7:0], k: 0});
      group_chars.push_back('{data: value[15:8], k: 0});
      group_chars.push_back('{data: d2, k: 0});
      group_chars.push_back('{data: field_crc(kbyte, value[7:0], value[15:8], d2), k: 0});
      chars_since_flow = 0;
      return '{data: kbyte, k: 1};
    end

    if (flow_pending) return flow_char();

    if (probe_pending) begin
      probe_pending = 0;
      probe_commit = when;
      ->probe_committed;
      return '{data: NBK_K_PROBE, k: 1};
    end

    if (packet_chars.size() > 0) begin
      tx_role = 1;
      tx_role_index = 8 - packet_chars.size();
      return packet_chars.pop_front();
    end

    if (tx_bits_q.size() > 0 && (far_xon || ignore_xoff)) begin
      logic [63:0] bits = tx_bits_q.pop_front();
      logic [1:0] kind = tx_kind_q.pop_front();
      if (!far_xon) packets_past_xoff++;
      for (int i = 7; i >= 0; i--) packet_chars.push_back('{data: bits[8*i+:8], k: 0});
      packets_sent++;
      return '{data: sop_of_kind(kind), k: 1};
    end

    return '{data: NBK_K_IDLE, k: 1};
  endfunction

  function automatic char_t flow_char();
    flow_pending = 0;
    chars_since_flow = 0;
    return '{data: own_xoff ? NBK_K_XOFF : NBK_K_XON, k: 1};
  endfunction

  initial begin
    link_tx = 1'b0;
    while (!PASSIVE) begin
      longint when;
      @(posedge clk);
      when = now_edge();
      far_xon = far_xon_next;
      if ((when - longint'(TX_OFFSET)) % longint'(NBK_CLOCKS_PER_BIT) == 0 && when >= longint'(TX_OFFSET)) begin
        if (tx_bit == 0) begin
          automatic char_t c = next_char(when);
          automatic bit rd_before = tx_rd;
          tx_shift = enc8b10b(c.data, c.k, tx_rd);
          if (flip_class >= 0 && tx_role == (flip_in_group ? 2 : 1) && tx_role_index >= flip_char) begin
            automatic int position = pick_flip(tx_prev_code, tx_shift, 10'h0, 0, rd_before,
                                               flip_class, $urandom_range(0, 3));
            if (position >= 0) begin
              if (verbose) $display("[%0t] %s: flip class %0d at bit %0d of %b", $time, NAME,
                                    flip_class, position, tx_shift);
              tx_shift = tx_shift ^ (10'h200 >> position);
              flip_class = -1;
              flips_done++;
            end
          end
          tx_prev_code = tx_shift;
          if (c.k && c.data != NBK_K_IDLE) kchars_sent++;
          chars_since_flow++;
          if (chars_since_flow >= NBK_FC_REFRESH_CHARS) flow_pending = 1;
        end
        link_tx <= tx_shift[9 - tx_bit];
        tx_bit = (tx_bit + 1) % NBK_BITS_PER_CHAR;
      end
    end
  end

  // -------------------------------------------------------------------
  // Receiver: picker follows every transition, one bit per period
  // -------------------------------------------------------------------

  initial begin
    forever begin
      longint when;
      logic sample;
      bit new_bit;
      @(posedge clk);
      if (!rx_active) continue;
      when = now_edge();
      sample = link_rx;
      new_bit = 0;
      if (rx_placed) begin
        rx_since++;
        if (rx_since == NBK_CLOCKS_PER_BIT) begin
          rx_since = 0;
          new_bit = 1;
          bit_edge = when;
        end
      end
      // Until the receiver is locked every transition is a placement, not a move,
      // so a far end coming out of reset leaves the drift counter alone
      if (sample !== rx_prev) begin
        if (!rx_placed || (!rx_locked && rx_since != 0)) begin
          rx_placed = 1;
          rx_since = 0;
          new_bit = 1;
          bit_edge = when;
        end else if (rx_since == 1) begin
          // The bit counted at the last when starts here: a period of 5
          drift++;
          rx_since = 0;
          bit_edge = when;
        end else if (rx_since == 3) begin
          drift--;
          rx_since = 0;
          new_bit = 1;
          bit_edge = when;
        end else if (rx_since == 2) begin
          picker_jumps++;
          rx_since = 0;
          new_bit = 1;
          bit_edge = when;
        end
      end
      rx_prev = sample;

      // A line without transitions for 14 bits is dead, even with a flipped bit joining two runs:
      // the next transition is a first placement, not a move
      quiet_cycles = (sample !== rx_prev_quiet) ? 0 : quiet_cycles + 1;
      rx_prev_quiet = sample;
      if (!chip_lock && quiet_cycles > 14 * NBK_CLOCKS_PER_BIT && rx_placed) begin
        rx_placed = 0;
        rx_aligned = 0;
        rx_old_left = 0;
        rx_locked = 0;
        rx_commas = 0;
        in_packet = 0;
        in_group = 0;
        lock_losses++;
        stale = 1;
      end
      if (rx_placed && rx_since == 2) take_bit(sample, bit_edge, drift);
    end
  end

  function automatic void take_bit(logic value, longint when, int bit_drift);
    rx_shift = {rx_shift[8:0], value};
    for (int i = 9; i > 0; i--) begin
      rx_bit_edges[i] = rx_bit_edges[i-1];
      rx_bit_drift[i] = rx_bit_drift[i-1];
    end
    rx_bit_edges[0] = when;
    rx_bit_drift[0] = bit_drift;
    rx_bit_count++;

    // The character in progress at the old alignment is still decoded. A
    // character that loses lock ends the bit: no comma in it sets an alignment.
    if (rx_old_left > 0) begin
      rx_old_left--;
      if (rx_old_left == 0) begin
        decode_char(1);
        if (!rx_placed) return;
      end
    end

    // A comma is known from its seventh bit. At a new alignment it ends the old
    // character grid; the comma's own character completes three bits later.
    if (is_comma({rx_shift[6:0], 3'b000}) && !(rx_aligned && rx_bit_count == 7)) begin
      if (rx_aligned) begin
        realigns++;
        if (rx_bit_count == NBK_BITS_PER_CHAR) begin
          decode_char(1);
          if (!rx_placed) return;
        end else begin
          rx_old_left = NBK_BITS_PER_CHAR - rx_bit_count;
        end
      end
      if (chip_lock && !rx_locked) rx_commas = 0;
      rx_aligned = 1;
      rx_bit_count = 7;
      rx_rd_from_comma = 1;
    end

    if (rx_aligned && rx_bit_count == NBK_BITS_PER_CHAR) begin
      rx_bit_count = 0;
      if (rx_rd_from_comma) rx_rd = rx_shift[9:8] == 2'b00 ? 1'b0 : 1'b1;
      rx_rd_from_comma = 0;
      decode_char(0);
    end
  endfunction

  function automatic void decode_char(bit old_alignment);
    dec_result_t r = dec8b10b(rx_shift, rx_rd);
    bit error = r.code_err || r.disp_err;
    bit deliver;
    if (!chip_lock && is_comma(rx_shift) && !error) begin
      if (rx_commas < 2) rx_commas++;
      if (rx_commas == 2) rx_locked = 1;
    end
    if (r.code_err) code_errors++;
    if (r.disp_err) disp_errors++;
    rx_char_index++;
    if (!old_alignment) last_char_edge = rx_bit_edges[9];
    if (char_log_on)
      char_log.push_back('{when: rx_bit_edges[9], data: r.data, k: r.k, code_err: r.code_err,
                           old_alignment: old_alignment});
    if (verbose && (r.code_err || r.disp_err))
      $display("[%0t] %s: %s error on %b at edge %0d", $time, NAME,
               r.code_err ? "code" : "disparity", rx_shift, rx_bit_edges[9]);
    deliver = chip_lock ? lock_step(r) : rx_locked;
    if (deliver) take_char(r, rx_bit_edges[9], rx_bit_drift[9]);
  endfunction

  // Lock by LOCK_CFG. Returns 1 for a character that goes on to the framing:
  // neither the comma that completes the lock nor the error that loses it does.
  function automatic bit lock_step(dec_result_t r);
    bit error = r.code_err || r.disp_err;
    if (!rx_locked) begin
      if (error) begin
        rx_commas = 0;
      end else if (is_comma(rx_shift)) begin
        rx_commas++;
        if (rx_commas >= lock_commas_of(lock_cfg)) begin
          rx_locked = 1;
          window_open = 0;
        end
      end
      return 0;
    end

    if (window_open && rx_char_index >= window_start + lock_window_of(lock_cfg)) window_open = 0;
    if (!error) return 1;
    if (!window_open) begin
      window_open = 1;
      window_start = rx_char_index;
      window_errors = 0;
    end
    window_errors++;
    if (window_errors < lock_errors_of(lock_cfg)) return 1;

    // A code error still drops the field group it falls in
    if (in_group && r.code_err) field_errors++;
    lose_lock();
    return 0;
  endfunction

  // Loss of lock cuts a packet and restarts the picker and the word alignment
  function automatic void lose_lock();
    if (verbose) $display("[%0t] %s: lock lost", $time, NAME);
    lock_losses++;
    if (in_packet) aborts++;
    in_packet = 0;
    in_group = 0;
    rx_locked = 0;
    rx_commas = 0;
    rx_aligned = 0;
    rx_old_left = 0;
    rx_placed = 0;
    window_open = 0;
    stale = 1;
  endfunction

  function automatic void take_char(dec_result_t r, longint when, int edge_drift);
    // Field characters first: a K-character or an error drops the group
    // A disparity error alone does not cut anything: the CRC decides
    if (in_group) begin
      if (r.k || r.code_err) begin
        field_errors++;
        in_group = 0;
      end else begin
        group_field[group_count] = r.data;
        group_count++;
        if (group_count == NBK_FIELD_CHARS) begin
          in_group = 0;
          take_group();
        end
        return;
      end
    end

    if (r.code_err) begin
      if (in_packet && verbose) $display("[%0t] %s: packet cut by a code error", $time, NAME);
      if (in_packet) aborts++;
      in_packet = 0;
      return;
    end

    if (r.k) begin
      case (r.data)
        NBK_K_SYNC, NBK_K_TRIG, NBK_K_PROBE_REPLY: begin
          in_group = 1;
          group_k = r.data;
          group_count = 0;
          group_edge = when;
          group_drift = edge_drift;
        end
        NBK_K_PROBE: begin
          far_probes++;
          if (reply_enable) begin
            reply_pending = 1;
            reply_probe_arrival = when;
            reply_probe_drift = 7'(edge_drift);
            reply_probe_stale = stale;
          end
        end
        NBK_K_XON: far_xon_next = 1;
        NBK_K_XOFF: far_xon_next = 0;
        NBK_K_SOP_HIT, NBK_K_SOP_TAG, NBK_K_SOP_CTRL: begin
          if (in_packet) aborts++;
          in_packet = 1;
          packet_kind = r.data == NBK_K_SOP_HIT ? NBK_KIND_HIT :
                        r.data == NBK_K_SOP_TAG ? NBK_KIND_TAG : NBK_KIND_CTRL;
          packet_bytes = 0;
          packet_edge = when;
          sops_received++;
          if (own_xoff) flow_pending = 1;
        end
        NBK_K_IDLE: begin
          if (in_packet) aborts++;
          in_packet = 0;
        end
        default: begin
          stray_chars++;
          if (verbose) $display("[%0t] %s: stray K-character %02h", $time, NAME, r.data);
        end
      endcase
      return;
    end

    if (!in_packet) begin
      stray_chars++;
      return;
    end
    packet_bits = {packet_bits[55:0], r.data};
    packet_bytes++;
    if (packet_bytes == 8) begin
      rx_packet_t p;
      in_packet = 0;
      p.kind = packet_kind;
      p.bits = packet_bits;
      p.when = packet_edge;
      p.crc_ok = packet_crc(packet_kind, packet_bits) == packet_bits[7:0];
      if (!p.crc_ok) crc_errors++;
      else packets_received++;
      if (verbose && !p.crc_ok)
        $display("[%0t] %s: bad CRC on %s", $time, NAME, packet_str(p.kind, p.bits));
      rx_q.push_back(p);
    end
  endfunction

  function automatic void take_group();
    logic [7:0] crc = field_crc(group_k, group_field[0], group_field[1], group_field[2]);
    if (crc != group_field[3]) begin
      if (verbose) $display("[%0t] %s: bad field CRC in group %02h", $time, NAME, group_k);
      field_errors++;
      return;
    end
    kgroups_received++;
    far_xon_next = !group_field[2][7];
    if (group_k == NBK_K_PROBE_REPLY && probe_outstanding) begin
      probe_outstanding = 0;
      probe_reply_seen = 1;
      probe_reply_edge = group_edge;
      probe_reply_turnaround = {group_field[1], group_field[0]};
      probe_reply_far = group_field[2][6:0];
      probe_reply_own = group_drift;
      take_probe_reply();
      ->probe_replied;
    end
  endfunction

  // Delay from a probe reply by the stale rules of the timing unit. A drift
  // counter set from the far end takes the moves made since the reply's
  // arrival edge on top, as if it had been set at that edge.
  function automatic void take_probe_reply();
    int rtt = int'(probe_reply_edge - probe_commit);
    int ta = int'(probe_reply_turnaround[14:0]);
    bit far_stale = probe_reply_turnaround[15];
    int far = int'($signed(probe_reply_far));
    int sum;
    if (stale || far_stale) stale_probes++;
    if (!stale && !far_stale) begin
      sum = int'($signed(16'(rtt - ta - far - probe_reply_own)));
      delay_value = sum >>> 1;
      delay_asym = sum[0];
    end else if (!far_stale) begin
      drift = far + (drift - probe_reply_own);
      sum = int'($signed(16'(rtt - ta)));
      delay_value = (sum - 2 * far) >>> 1;
      delay_asym = sum[0];
    end else if (stale || !delay_valid) begin
      sum = int'($signed(16'(rtt - ta)));
      delay_value = (sum - 2 * probe_reply_own) >>> 1;
      delay_asym = sum[0];
    end
    delay_valid = 1;
    stale = 0;
  endfunction

  // -------------------------------------------------------------------
  // Tasks
  // -------------------------------------------------------------------

  task automatic send_packet(logic [1:0] kind, logic [63:0] bits);
    tx_kind_q.push_back(kind);
    tx_bits_q.push_back(bits);
  endtask

  task automatic wait_tx_empty();
    while (tx_bits_q.size() > 0 || packet_chars.size() > 0) @(posedge clk);
  endtask

  // SYNC with the given correction; returns the commit when of its K-character
  task automatic send_sync(logic [15:0] correction, logic [6:0] seq, output longint commit);
    sync_correction = correction;
    sync_sequence = seq;
    sync_pending = 1;
    @(sync_committed);
    commit = sync_commit;
  endtask

  // TRIG whose age is the latency from when `moment` to the commit when
  task automatic send_trig(logic [6:0] id, longint moment, output longint commit,
                           output logic [15:0] age);
    trig_id = id;
    trig_moment = moment;
    trig_pending = 1;
    @(trig_committed);
    commit = trig_commit;
    age = trig_age;
  endtask

  // PROBE and the delay taken from its reply, as the chip takes it
  task automatic probe(output int delay, output bit asym, output bit ok);
    longint started;
    probe_reply_seen = 0;
    probe_pending = 1;
    @(probe_committed);
    probe_outstanding = 1;
    started = now_edge();
    while (!probe_reply_seen && now_edge() - started < PROBE_OUTSTANDING_CYCLES) @(posedge clk);
    probe_outstanding = 0;
    ok = probe_reply_seen;
    delay = delay_value;
    asym = delay_asym;
  endtask

  task automatic send_flow_state();
    flow_pending = 1;
  endtask

  task automatic set_xoff(bit xoff);
    if (own_xoff != xoff) begin
      own_xoff = xoff;
      flow_pending = 1;
    end
  endtask

  function automatic void clear_drift();
    drift = 0;
  endfunction

endmodule
