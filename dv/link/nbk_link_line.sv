// Line model with bit flips and delay steps, and the reference receiver
// that predicts what nbk_link_rx must report for the bits the line carries
module nbk_link_line #(
    parameter string NAME = "path"
) (
    input  logic        clk,
    input  longint      cycle,
    input  logic [15:0] res_offset,
    input  logic        line_in,
    output logic        line_out,
    input  logic [ 1:0] grid_phase,
    input  logic        grid_valid,
    // receiver under test
    input  logic [ 1:0] rx_mode,
    input  logic        rx_rst,
    input  logic [ 7:0] lock_errors,
    input  logic [15:0] lock_window,
    input  logic [ 7:0] lock_commas,
    input  logic        m_sop_valid,
    input  logic [ 1:0] m_sop_kind,
    input  logic        m_pkt_valid,
    input  logic [63:0] m_pkt_data,
    input  logic [ 1:0] m_pkt_kind,
    input  logic        m_pkt_crc_ok,
    input  logic        m_pkt_abort,
    input  logic        m_kg_valid,
    input  logic [ 2:0] m_kg_type,
    input  logic [15:0] m_kg_value,
    input  logic [ 6:0] m_kg_id,
    input  logic [15:0] m_kg_arrival,
    input  logic [ 7:0] m_kg_drift,
    input  logic        far_xoff,
    input  logic        m_loop_valid,
    input  logic        locked,
    input  logic [ 7:0] drift,
    input  logic        code_error_event,
    input  logic        disp_error_event,
    input  logic        field_error_event,
    input  logic        prbs_error_event,
    input  logic        lock_lost_event,
    input  logic        abort_event
);

  import nbk_link_codec_pkg::*;
  `include "nbk_defs.vh"
  `include "nbk_tb.svh"

  // Line: k whole cycles plus a fraction gives a link delay of k + 1

  int unsigned delay_cycles = 0;
  int unsigned phase_ps = 5000;
  bit history[64];
  longint dead_from = -1;
  longint dead_until = -1;
  bit flip_at[longint];
  longint arrival_of[longint];
  longint last_input_out = -1;
  longint step_cycles[$];
  int step_sizes[$];
  bit step_counted[$];

  initial begin
    line_out = 1'b0;
    forever begin
      longint now_cycle, source;
      @(posedge clk);
      #(phase_ps * 1ps);
      now_cycle = cycle;
      history[now_cycle%64] = line_in && !dead_at(now_cycle);
      source = now_cycle - longint'(delay_cycles);
      if (source >= 0) begin
        line_out = history[source%64] ^ flip_at.exists(source);
        if (!arrival_of.exists(source)) arrival_of[source] = now_cycle + 1;
        if (source > last_input_out) last_input_out = source;
        if (arrival_of.exists(source - 400)) arrival_of.delete(source - 400);
        if (flip_at.exists(source - 400)) flip_at.delete(source - 400);
      end
    end
  end

  function automatic bit [15:0] res_at(longint at_cycle);
    return 16'(res_offset + 16'(at_cycle));
  endfunction

  // A dead line carries 0 from its input end, from the value on the wire in
  // cycle from_cycle on, until the line is revived
  function automatic bit dead_at(longint at_cycle);
    return dead_from >= 0 && at_cycle >= dead_from && (dead_until < 0 || at_cycle < dead_until);
  endfunction

  task automatic set_dead(bit dead, longint from_cycle);
    if (dead) begin
      dead_from = from_cycle;
      dead_until = -1;
    end else begin
      dead_until = from_cycle;
    end
  endtask

  task automatic set_line(int unsigned whole_cycles, int unsigned phase);
    delay_cycles = whole_cycles;
    phase_ps = phase;
  endtask

  // One-cycle step while the receiver runs: the picker must follow it
  task automatic step_delay(int step);
    delay_cycles = int'(delay_cycles) + step;
    step_cycles.push_back(cycle);
    step_sizes.push_back(step);
    step_counted.push_back(model_locked);
  endtask

  // Drift counter once the picker has followed every step before at_cycle
  function automatic bit [7:0] drift_at(longint at_cycle);
    int sum = 0;
    foreach (step_cycles[i]) if (step_counted[i] && step_cycles[i] < at_cycle) sum += step_sizes[i];
    return 8'(sum);
  endfunction

  // Flip the line for the whole bit cell that starts at cell_cycle
  task automatic flip_cell(longint cell_cycle);
    for (int i = 0; i < NBK_CLOCKS_PER_BIT; i++) flip_at[cell_cycle+i] = 1;
  endtask

  function automatic longint arrival_lookup(longint cell_cycle);
    for (int i = 0; i < NBK_CLOCKS_PER_BIT; i++) begin
      if (arrival_of.exists(cell_cycle + i)) return arrival_of[cell_cycle+i];
    end
    return -1;
  endfunction

  function automatic bit step_near(longint at_cycle, int lead, int lag);
    foreach (step_cycles[i]) begin
      if (step_cycles[i] >= at_cycle - lead && step_cycles[i] <= at_cycle + lag) return 1;
    end
    return 0;
  endfunction

  // Expected and seen receiver events

  localparam int Q_SOP = 0;
  localparam int Q_PKT = 1;
  localparam int Q_KG = 2;
  localparam int Q_FAR = 3;
  localparam int Q_LOCK = 4;
  localparam int NUM_QUEUES = 5;
  localparam int STALE_CYCLES = 80;

  typedef struct {
    longint earliest;
    longint deadline;
    longint at;
    bit abort;
    bit [63:0] data;
    bit [1:0] kind;
    bit crc_ok;
    bit [2:0] kg_type;
    bit [15:0] value;
    bit [6:0] id;
    bit [15:0] arrival;
    bit [15:0] commit;
    bit settled;
    bit [7:0] drift;
    bit level;
    bit by_lock;
  } event_t;

  event_t expected_q[NUM_QUEUES][$];
  event_t seen_q[NUM_QUEUES][$];
  event_t kg_log[$];
  string queue_name[NUM_QUEUES] = '{"start-of-packet", "packet", "K-group", "far_xoff", "locked"};

  // Expected counts and seen counts since the last mark
  int exp_code, exp_disp, exp_field, exp_abort, exp_lost, exp_packets, exp_crc_bad;
  int exp_far_unlocked;
  int seen_code, seen_disp, seen_field, seen_abort, seen_abort_event, seen_lost, seen_packets;
  int seen_crc_bad, seen_prbs;
  int total_packets, total_kgroups;

  // PRBS checker and the characters a loopback port must send back
  int exp_prbs, prbs_reseeds, prbs_checked;
  bit prbs_seeded;
  bit [6:0] prbs_state;
  typedef struct {
    bit k;
    bit [7:0] value;
    longint arrival;
  } looped_t;
  looped_t loop_q[$];
  int loop_dropped;
  longint mode_changed = 0;
  bit [1:0] mode_last = NBK_PORT_MODE_NORMAL;

  // Reference receiver state

  typedef struct {
    bit value;
    longint cell_start;
    longint arrival;
  } line_bit_t;

  line_bit_t bit_q[$];
  bit [9:0] recent_bits;
  longint recent_cell[16];
  longint recent_arrival[16];
  longint bit_count;
  bit aligned;
  longint align_base;
  longint old_char_end = -1;
  bit realign_pending;
  bit rd;
  bit model_locked;
  int comma_count;
  bit window_open;
  longint window_start;
  int window_count;
  longint char_count;
  bit in_packet;
  int packet_chars;
  bit [63:0] packet_data;
  bit [1:0] packet_kind;
  bit in_group;
  int group_chars;
  bit [7:0] group_k;
  bit [7:0] group_field[4];
  longint group_arrival;
  longint group_cell;
  bit [7:0] group_drift;
  bit far_state;
  int ref_delay;
  bit reset_seen;
  longint reset_first_edge;
  longint reset_last_edge;
  bit rx_rst_last;
  bit rx_in_reset;
  longint code_errors_seen;

  function automatic int unsigned at_least_one(int unsigned value);
    return value == 0 ? 1 : value;
  endfunction

  function automatic void push_expected(int queue, event_t item);
    // Chars cut by a receiver reset may or may not be reported
    if (reset_seen && item.deadline >= reset_first_edge && item.earliest <= reset_last_edge)
      return;
    if (trace) $display("%s model: cycle %0d expects %s by %0d (crc_ok %0d)", NAME, cycle, queue_name[queue],
                        item.deadline, item.crc_ok);
    expected_q[queue].push_back(item);
  endfunction

  function automatic event_t timed(longint char_arrival);
    event_t item;
    item = '{default: 0};
    item.earliest = char_arrival + 36;
    item.deadline = char_arrival + 52;
    return item;
  endfunction

  function automatic void clear_state();
    aligned = 0;
    old_char_end = -1;
    realign_pending = 0;
    model_locked = 0;
    comma_count = 0;
    window_open = 0;
    in_packet = 0;
    in_group = 0;
    prbs_seeded = 0;
  endfunction

  function automatic void lose_lock(longint char_arrival);
    event_t item = timed(char_arrival);
    model_locked = 0;
    exp_lost++;
    item.level = 0;
    push_expected(Q_LOCK, item);

    // The far-end state is XON from the cycle after the first one without lock
    if (far_state) begin
      far_state = 0;
      item = timed(char_arrival);
      item.earliest++;
      item.deadline++;
      item.level = 0;
      item.by_lock = 1;
      push_expected(Q_FAR, item);
      exp_far_unlocked++;
    end
    if (in_packet) begin
      item = timed(char_arrival);
      item.abort = 1;
      exp_abort++;
      push_expected(Q_PKT, item);
    end
    in_packet = 0;
    in_group = 0;
    aligned = 0;
    old_char_end = -1;
    comma_count = 0;
    window_open = 0;
    prbs_seeded = 0;
    ref_delay = int'(delay_cycles) + 1 - int'($signed(drift_at(char_arrival)));
  endfunction

  function automatic void deliver_group(longint char_arrival);
    event_t item = timed(char_arrival);
    bit [7:0] crc = field_crc(group_k, group_field[0], group_field[1], group_field[2]);
    if (crc != group_field[3]) begin
      exp_field++;
      return;
    end
    case (group_k)
      NBK_K_SYNC: item.kg_type = NBK_KGROUP_SYNC;
      NBK_K_TRIG: item.kg_type = NBK_KGROUP_TRIG;
      default: item.kg_type = NBK_KGROUP_PROBE_REPLY;
    endcase
    item.value = {group_field[1], group_field[0]};
    item.id = group_field[2][6:0];
    item.arrival = res_at(group_arrival);
    item.commit = res_at(group_cell);
    item.settled = !step_near(group_arrival, 100, 0);
    item.drift = group_drift;
    push_expected(Q_KG, item);
    set_far(group_field[2][7], char_arrival);
  endfunction

  function automatic void set_far(bit value, longint char_arrival);
    event_t item;
    if (value == far_state) return;
    far_state = value;
    item = timed(char_arrival);
    item.level = value;
    push_expected(Q_FAR, item);
  endfunction

  function automatic void cut_packet(longint char_arrival);
    event_t item;
    if (!in_packet) return;
    item = timed(char_arrival);
    item.abort = 1;
    exp_abort++;
    push_expected(Q_PKT, item);
    in_packet = 0;
  endfunction

  function automatic void handle_k(bit [7:0] value, longint char_arrival, longint cell_start);
    event_t item;
    case (value)
      NBK_K_SYNC, NBK_K_TRIG, NBK_K_PROBE_REPLY: begin
        in_group = 1;
        group_chars = 0;
        group_k = value;
        group_arrival = char_arrival;
        group_cell = cell_start;
        group_drift = drift_at(char_arrival);
      end
      NBK_K_XON: set_far(0, char_arrival);
      NBK_K_XOFF: set_far(1, char_arrival);
      NBK_K_PROBE, NBK_K_PROBE_ALL: begin
        item = timed(char_arrival);
        item.kg_type = value == NBK_K_PROBE ? NBK_KGROUP_PROBE : NBK_KGROUP_PROBE_ALL;
        item.arrival = res_at(char_arrival);
        item.commit = res_at(cell_start);
        item.settled = !step_near(char_arrival, 100, 0);
        item.drift = drift_at(char_arrival);
        push_expected(Q_KG, item);
      end
      NBK_K_SOP_CTRL, NBK_K_SOP_HIT, NBK_K_SOP_TAG: begin
        cut_packet(char_arrival);
        in_packet = 1;
        packet_chars = 0;
        packet_kind = value == NBK_K_SOP_HIT ? NBK_KIND_HIT :
                      value == NBK_K_SOP_TAG ? NBK_KIND_TAG : NBK_KIND_CTRL;
        item = timed(char_arrival);
        item.kind = packet_kind;
        push_expected(Q_SOP, item);
      end
      default: cut_packet(char_arrival);  // IDLE and K28.7
    endcase
  endfunction

  function automatic void handle_char(bit [9:0] code, longint char_arrival, longint cell_start);
    decode_t result;
    bit comma;
    event_t item;
    bit is_error;

    if (realign_pending && bit_count - 10 == align_base) begin
      rd = code[9:8] == 2'b11;
      realign_pending = 0;
    end
    result = decode(code, rd);
    if (trace) $display("%s model: cycle %0d char %b arrival %0d %s%s%s locked %0d commas %0d", NAME, cycle, code,
                        char_arrival, char_name(result.k, result.byte_value),
                        result.code_err ? " code error" : "", result.disp_err ? " disparity error" : "",
                        model_locked, comma_count);
    rd = result.rd_out;
    char_count++;
    comma = !result.code_err && result.k && (result.byte_value == NBK_K_IDLE ||
        result.byte_value == NBK_K_SOP_HIT || result.byte_value == 8'hFC);
    if (result.code_err) exp_code++;
    if (result.disp_err) exp_disp++;

    if (!model_locked) begin
      if (result.code_err || result.disp_err) comma_count = 0;
      else if (comma) begin
        comma_count++;
        if (comma_count >= at_least_one(lock_commas)) begin
          model_locked = 1;
          window_open = 0;
          // a comma is known from its seventh bit
          item = timed(char_arrival);
          item.earliest = char_arrival + 24;
          item.level = 1;
          push_expected(Q_LOCK, item);
        end
      end
      return;
    end

    // Loss of lock by errors within the window
    is_error = result.code_err || result.disp_err;
    if (window_open && char_count >= window_start + at_least_one(lock_window)) window_open = 0;
    if (is_error) begin
      if (!window_open) begin
        window_open = 1;
        window_start = char_count;
        window_count = 0;
      end
      window_count++;
      if (window_count >= at_least_one(lock_errors)) begin
        if (in_group) exp_field += result.code_err;
        lose_lock(char_arrival);
        return;
      end
    end

    if (rx_mode == NBK_PORT_MODE_PRBS) begin
      prbs_char(result);
      return;
    end
    if (rx_mode == NBK_PORT_MODE_LOOPBACK) begin
      looped_t item;
      if (result.code_err) begin
        loop_dropped++;
        return;
      end
      item.k = result.k;
      item.value = result.byte_value;
      item.arrival = char_arrival;
      loop_q.push_back(item);
      return;
    end

    if (in_group) begin
      if (result.code_err) begin
        exp_field++;
        in_group = 0;
        return;
      end
      if (result.k) begin
        exp_field++;
        in_group = 0;
      end else begin
        group_field[group_chars] = result.byte_value;
        group_chars++;
        if (group_chars == NBK_FIELD_CHARS) begin
          in_group = 0;
          deliver_group(char_arrival);
        end
        return;
      end
    end

    if (result.code_err) begin
      cut_packet(char_arrival);
      return;
    end
    if (result.k) begin
      handle_k(result.byte_value, char_arrival, cell_start);
      return;
    end
    if (in_packet) begin
      packet_data = {packet_data[55:0], result.byte_value};
      packet_chars++;
      if (packet_chars == NBK_CHARS_PER_PACKET - 1) begin
        item = timed(char_arrival);
        item.data = packet_data;
        item.kind = packet_kind;
        item.crc_ok = packet_crc(packet_kind, packet_data) == packet_data[7:0];
        exp_packets++;
        if (!item.crc_ok) exp_crc_bad++;
        push_expected(Q_PKT, item);
        in_packet = 0;
      end
    end
  endfunction

  // PRBS checker: seeds from the first data character, and again after a
  // relock. A code error moves the sequence on without a count, 4 or more
  // wrong bits are all counted and reseed from the character. K-characters
  // carry no sequence bits.
  function automatic void prbs_char(decode_t result);
    bit [7:0] wanted;
    int wrong;
    if (result.k && !result.code_err) return;
    if (!prbs_seeded) begin
      if (result.code_err) return;
      prbs_state = result.byte_value[6:0];
      prbs_seeded = 1;
      return;
    end
    {prbs_state, wanted} = prbs_step(prbs_state);
    if (result.code_err) return;
    wrong = bits_set(wanted ^ result.byte_value);
    exp_prbs += wrong;
    prbs_checked++;
    if (trace && wrong > 0) $display("%s model: cycle %0d PRBS %02h, expected %02h, %0d wrong", NAME,
                                     cycle, result.byte_value, wanted, wrong);
    if (wrong >= 4) begin
      prbs_state = result.byte_value[6:0];
      prbs_reseeds++;
    end
  endfunction

  // Aligner: the seven-bit comma sequence at a new position realigns. A
  // character already in progress at the old position is still completed, and
  // characters leave in the order their last bits arrive.

  function automatic void handle_bit(line_bit_t line_bit);
    longint comma_start;
    recent_bits = {recent_bits[8:0], line_bit.value};
    recent_cell[bit_count%16] = line_bit.cell_start;
    recent_arrival[bit_count%16] = line_bit.arrival;
    bit_count++;
    if ((aligned && bit_count > align_base && (bit_count - align_base) % 10 == 0) ||
        bit_count == old_char_end) begin
      handle_char(recent_bits, recent_arrival[(bit_count-10)%16], recent_cell[(bit_count-10)%16]);
    end
    if (bit_count >= 7 && is_comma_bits(recent_bits[6:0])) begin
      comma_start = bit_count - 7;
      if (!aligned || (comma_start - align_base) % 10 != 0) begin
        if (aligned && (bit_count - align_base) % 10 != 0)
          old_char_end = bit_count + 10 - (bit_count - align_base) % 10;
        if (!model_locked) comma_count = 0;
        aligned = 1;
        align_base = comma_start;
        realign_pending = 1;
      end
    end
  endfunction

  // Seen events
  function automatic void push_seen(int queue, event_t item);
    item.at = cycle;
    seen_q[queue].push_back(item);
  endfunction

  function automatic void compare(int queue, event_t want, event_t got);
    string where = $sformatf("%s %s", NAME, queue_name[queue]);
    `NBK_CHECK(got.at >= want.earliest && got.at <= want.deadline, $sformatf(
               "%s reported in cycle %0d, expected in %0d..%0d", where, got.at, want.earliest,
               want.deadline));
    case (queue)
      Q_SOP: `NBK_CHECK_EQ(got.kind, want.kind, {where, " kind"});
      Q_PKT: begin
        `NBK_CHECK_EQ(got.abort, want.abort, {where, " abort"});
        if (!want.abort && !got.abort) begin
          `NBK_CHECK_EQ(got.data, want.data, {where, " data"});
          `NBK_CHECK_EQ(got.kind, want.kind, {where, " kind"});
          `NBK_CHECK_EQ(got.crc_ok, want.crc_ok, {where, " crc_ok"});
        end
      end
      Q_KG: begin
        `NBK_CHECK_EQ(got.kg_type, want.kg_type, {where, " type"});
        `NBK_CHECK_EQ(got.value, want.value, {where, " value"});
        `NBK_CHECK_EQ(got.id, want.id, {where, " id"});
        // arrival minus drift stays at the commit plus the first placement's delay
        `NBK_CHECK_EQ(16'(got.arrival - {{8{got.drift[7]}}, got.drift}), 16'(want.commit + ref_delay),
                      {where, " arrival minus drift"});
        if (want.settled) begin
          `NBK_CHECK_EQ(got.arrival, want.arrival, {where, " arrival"});
          `NBK_CHECK_EQ(got.drift, want.drift, {where, " drift"});
        end
        got.commit = want.commit;
        got.settled = want.settled;
        kg_log.push_back(got);
      end
      Q_FAR: begin
        `NBK_CHECK_EQ(got.level, want.level, {where, " level"});
        if (want.by_lock) begin
          `NBK_CHECK(got.at == lock_fell_at + 1, $sformatf(
                     "%s returns to XON in cycle %0d, the receiver is unlocked from cycle %0d",
                     where, got.at, lock_fell_at));
        end
      end
      default: `NBK_CHECK_EQ(got.level, want.level, {where, " level"});
    endcase
  endfunction

  bit far_last;
  bit locked_last;
  longint lock_fell_at = -1;
  bit grid_seen = 0;
  bit source_hist[16];

  always @(posedge clk) line_cycle();

  task automatic line_cycle();
    event_t item;
    automatic longint sample_cycle = cycle;
    longint arrival;

    // Receiver reset: rst high in cycles S .. L resets it at edges S+1 .. L+1
    if (!rx_rst && rx_rst_last) begin
      reset_last_edge = sample_cycle;
      rx_in_reset = 0;
      step_cycles.delete();
      step_sizes.delete();
      step_counted.delete();
      far_state = 0;
      ref_delay = int'(delay_cycles) + 1;
    end

    // Source bits, one a cell. The grid is known from the third bit of the
    // first character, so its first two cells are taken from the history.
    source_hist[sample_cycle%16] = (line_in && !dead_at(sample_cycle)) ^ flip_at.exists(sample_cycle);
    if (grid_valid && !grid_seen) begin
      longint last_cell = sample_cycle - (sample_cycle - longint'(grid_phase)) % NBK_CLOCKS_PER_BIT;
      grid_seen = 1;
      for (longint cell_cycle = last_cell - 2 * NBK_CLOCKS_PER_BIT; cell_cycle < sample_cycle;
           cell_cycle += NBK_CLOCKS_PER_BIT) begin
        line_bit_t line_bit;
        line_bit.value = source_hist[cell_cycle%16];
        line_bit.cell_start = cell_cycle;
        line_bit.arrival = -1;
        bit_q.push_back(line_bit);
      end
    end
    if (grid_valid && sample_cycle % NBK_CLOCKS_PER_BIT == longint'(grid_phase)) begin
      line_bit_t line_bit;
      line_bit.value = (line_in && !dead_at(sample_cycle)) ^ flip_at.exists(sample_cycle);
      line_bit.cell_start = sample_cycle;
      line_bit.arrival = -1;
      bit_q.push_back(line_bit);
    end
    while (bit_q.size() > 0 && last_input_out >= bit_q[0].cell_start) begin
      automatic line_bit_t line_bit = bit_q.pop_front();
      arrival = arrival_lookup(line_bit.cell_start);
      line_bit.arrival = arrival;
      if (reset_seen && arrival >= reset_first_edge && arrival <= reset_last_edge) clear_state();
      else handle_bit(line_bit);
    end

    // Receiver outputs, from the first edge on
    if (sample_cycle == 0) begin
      // flops take their first reset at edge 1
    end else if (reset_seen && sample_cycle >= reset_first_edge && sample_cycle <= reset_last_edge) begin
      `NBK_CHECK(!(m_sop_valid || m_pkt_valid || m_pkt_abort || m_kg_valid),
                 $sformatf("%s receiver reports an event during reset", NAME));
      `NBK_CHECK(!locked && !far_xoff, $sformatf("%s locked or far_xoff set during reset", NAME));
    end else begin
      if (rx_mode == NBK_PORT_MODE_NORMAL && sample_cycle > mode_changed + 2 * NBK_CLOCKS_PER_CHAR)
        `NBK_CHECK(!m_loop_valid, $sformatf("%s m_loop_valid in normal mode", NAME));
      item = '{default: 0};
      if (m_sop_valid) begin
        item.kind = m_sop_kind;
        push_seen(Q_SOP, item);
      end
      if (m_pkt_valid || m_pkt_abort) begin
        `NBK_CHECK(!(m_pkt_valid && m_pkt_abort), $sformatf(
                   "%s m_pkt_valid and m_pkt_abort together", NAME));
        item.abort = m_pkt_abort;
        item.data = m_pkt_data;
        item.kind = m_pkt_kind;
        item.crc_ok = m_pkt_crc_ok;
        push_seen(Q_PKT, item);
        if (m_pkt_valid) begin
          seen_packets++;
          total_packets++;
          if (!m_pkt_crc_ok) seen_crc_bad++;
        end
      end
      if (m_kg_valid) begin
        item.kg_type = m_kg_type;
        item.value = m_kg_value;
        item.id = m_kg_id;
        item.arrival = m_kg_arrival;
        item.drift = m_kg_drift;
        push_seen(Q_KG, item);
        total_kgroups++;
      end
      if (far_xoff !== far_last) begin
        item.level = far_xoff;
        push_seen(Q_FAR, item);
      end
      if (locked !== locked_last) begin
        item.level = locked;
        push_seen(Q_LOCK, item);
        if (locked === 1'b0) lock_fell_at = sample_cycle;
      end

      // No XOFF is kept past a cycle without lock
      if (locked_last === 1'b0 && far_xoff !== 1'b0) begin
        `NBK_ERROR($sformatf("%s far_xoff %b in cycle %0d, after a cycle without lock", NAME,
                             far_xoff, sample_cycle));
      end
      if (trace && (code_error_event || disp_error_event || lock_lost_event || m_pkt_abort))
        $display("%s receiver: cycle %0d code %0d disparity %0d lock lost %0d abort %0d", NAME,
                 sample_cycle, code_error_event, disp_error_event, lock_lost_event, m_pkt_abort);
      seen_code += code_error_event;
      seen_disp += disp_error_event;
      seen_field += field_error_event;
      seen_abort += m_pkt_abort;
      seen_abort_event += abort_event;
      seen_lost += lock_lost_event;
      seen_prbs += prbs_error_event;
    end
    far_last = far_xoff;
    locked_last = locked;
    if (rx_mode != mode_last) begin
      mode_changed = sample_cycle;
      mode_last = rx_mode;
      prbs_seeded = 0;
    end

    if (rx_rst && !rx_rst_last) begin
      reset_seen = 1;
      reset_first_edge = sample_cycle + 1;
      reset_last_edge = 64'h7fff_ffff_ffff;
      rx_in_reset = 1;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        expected_q[q].delete();
        seen_q[q].delete();
      end
    end
    rx_rst_last = rx_rst;

    // Match in order, then look for late or unexpected events
    for (int q = 0; q < NUM_QUEUES; q++) begin
      while (expected_q[q].size() > 0 && seen_q[q].size() > 0) begin
        compare(q, expected_q[q].pop_front(), seen_q[q].pop_front());
      end
      if (expected_q[q].size() > 0 && expected_q[q][0].deadline < sample_cycle) begin
        `NBK_ERROR($sformatf("%s %s missing, expected by cycle %0d", NAME, queue_name[q],
                             expected_q[q][0].deadline));
        void'(expected_q[q].pop_front());
      end
      if (seen_q[q].size() > 0 && seen_q[q][0].at + STALE_CYCLES < sample_cycle) begin
        `NBK_ERROR($sformatf("%s unexpected %s in cycle %0d", NAME, queue_name[q], seen_q[q][0].at));
        void'(seen_q[q].pop_front());
      end
    end
  endtask

  bit trace;

  initial begin
    trace = $test$plusargs("trace_line");
    bit_count = 0;
    char_count = 0;
    far_state = 0;
    rd = 0;
    ref_delay = 1;
    clear_state();
  end

  // Counts since the last mark

  task automatic mark_counts();
    exp_code = 0;
    exp_disp = 0;
    exp_field = 0;
    exp_abort = 0;
    exp_lost = 0;
    exp_packets = 0;
    exp_crc_bad = 0;
    exp_far_unlocked = 0;
    seen_code = 0;
    seen_disp = 0;
    seen_field = 0;
    seen_abort = 0;
    seen_abort_event = 0;
    seen_lost = 0;
    seen_packets = 0;
    seen_crc_bad = 0;
    seen_prbs = 0;
    exp_prbs = 0;
    prbs_reseeds = 0;
    prbs_checked = 0;
    loop_dropped = 0;
  endtask

  task automatic check_counts(string label);
    string where = $sformatf("%s %s", NAME, label);
    for (int waited = 0; waited < 200; waited++) begin
      bit pending = 0;
      for (int q = 0; q < NUM_QUEUES; q++) pending |= expected_q[q].size() > 0 || seen_q[q].size() > 0;
      if (!pending) break;
      @(posedge clk);
    end
    `NBK_CHECK_EQ(seen_code, exp_code, {where, " code errors"});
    `NBK_CHECK_EQ(seen_disp, exp_disp, {where, " disparity errors"});
    `NBK_CHECK_EQ(seen_field, exp_field, {where, " field errors"});
    `NBK_CHECK_EQ(seen_abort, exp_abort, {where, " m_pkt_abort pulses"});
    `NBK_CHECK_EQ(seen_abort_event, exp_abort, {where, " abort_event pulses"});
    `NBK_CHECK_EQ(seen_lost, exp_lost, {where, " lock losses"});
    `NBK_CHECK_EQ(seen_packets, exp_packets, {where, " packets"});
    `NBK_CHECK_EQ(seen_crc_bad, exp_crc_bad, {where, " packets with a bad CRC"});
    `NBK_CHECK_EQ(seen_prbs, exp_prbs, {where, " PRBS errors"});
    for (int q = 0; q < NUM_QUEUES; q++) begin
      `NBK_CHECK_EQ(expected_q[q].size(), 0, {where, " ", queue_name[q], " events still expected"});
      `NBK_CHECK_EQ(seen_q[q].size(), 0, {where, " ", queue_name[q], " events unmatched"});
    end
    $display("%s: %0d packets (%0d bad CRC), code %0d, disparity %0d, field %0d, aborts %0d, lock losses %0d",
             where, exp_packets, exp_crc_bad, exp_code, exp_disp, exp_field, exp_abort, exp_lost);
  endtask

endmodule
