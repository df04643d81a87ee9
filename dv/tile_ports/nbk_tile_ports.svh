// Port test modes and error counters under injected bit flips, included in the tile testbench module

// -------------------------------------------------------------------
// Line watcher: an independent receiver with a PRBS-7 checker
// -------------------------------------------------------------------

// One watcher sits on every line's output, where the chip's receiver sees the
// flips, and one on the transmitter pin that drives it, where the clean stream
// is used to predict the characters ahead and to time the test modes.
class line_watch;
  string name;

  // LOCK_CFG of the receiving chip
  logic [31:0] lock_cfg = NBK_RST_LOCK_CFG;

  // Picker: the sampling point two samples after the last transition
  logic previous = 1'b0;
  bit placed = 0;
  int since = 0;
  longint bit_edge = 0;

  // Word alignment and decode
  logic [9:0] shift = '0;
  longint edges [10];
  int bit_count = 0;
  bit aligned = 0;
  int old_left = 0;
  bit rd = 0;
  bit rd_from_comma = 0;
  int commas = 0;
  bit locked = 0;
  longint char_index = 0;
  bit window_open = 0;
  longint window_start = 0;
  int window_count = 0;

  // Counters, as the chip keeps them
  int code_errors = 0;
  int disp_errors = 0;
  int ambiguous = 0;
  int crc_errors = 0;
  int field_errors = 0;
  int aborts = 0;
  int packets = 0;
  int prbs_errors = 0;
  int reseeds = 0;
  int realigns = 0;
  int lock_losses = 0;

  // PRBS-7 checker, x^7 + x^6 + 1; history[i] is the sequence bit i + 1 back
  bit prbs_check = 0;
  bit seeded = 0;
  logic [6:0] history = '0;

  // Packets and field groups, interpreted only in normal mode
  bit frame = 1;
  bit in_packet = 0;
  logic [1:0] packet_kind;
  logic [63:0] packet_bits;
  int packet_bytes = 0;
  bit in_group = 0;
  logic [7:0] group_k;
  logic [7:0] group_field [4];
  int group_count = 0;
  bit log_packets = 0;
  rx_packet_t packet_log [$];

  // Decoded characters with their arrival edges, for the PRBS checker of a
  // port whose test-mode window is known only afterwards
  typedef struct {
    longint arrival;
    bit code_err;
    bit k;
    logic [7:0] data;
    bit after_lock;
  } char_t;
  bit relocked = 0;
  char_t char_log [$];

  // Clean stream: the last character, the IDLE rhythm and the test-mode run
  bit strict_idle = 1;
  longint last_commit = -1;
  logic [9:0] last_code = '0;
  int since_idle = -1;
  int consistent = 0;
  bit run_active = 0;
  longint run_start = -1;
  longint run_end = -1;
  longint streak_start = -1;
  longint last_data_commit = -1;
  longint log_commit [64];
  logic [9:0] log_code [64];
  longint chars_seen = 0;

  function new(string name);
    this.name = name;
  endfunction

  function void sample(logic value, longint when);
    if (placed) begin
      since++;
      if (since == NBK_CLOCKS_PER_BIT) begin
        since = 0;
        bit_edge = when;
      end
    end
    if (value !== previous) begin
      placed = 1;
      since = 0;
      bit_edge = when;
    end
    previous = value;
    if (placed && since == 2) take_bit(value, bit_edge);
  endfunction

  function void take_bit(logic value, longint when);
    shift = {shift[8:0], value};
    for (int i = 9; i > 0; i--) edges[i] = edges[i-1];
    edges[0] = when;
    bit_count++;

    if (old_left > 0) begin
      old_left--;
      if (old_left == 0) decode();
    end

    // A comma is known from its seventh bit; the character in progress at the
    // old alignment is still decoded
    if ((shift[6:0] == 7'b0011111 || shift[6:0] == 7'b1100000) && !(aligned && bit_count == 7)) begin
      if (aligned) begin
        realigns++;
        if (bit_count == NBK_BITS_PER_CHAR) decode();
        else old_left = NBK_BITS_PER_CHAR - bit_count;
      end
      if (!locked) commas = 0;
      aligned = 1;
      bit_count = 7;
      rd_from_comma = 1;
    end

    if (aligned && bit_count == NBK_BITS_PER_CHAR) begin
      bit_count = 0;
      if (rd_from_comma) rd = shift[9:8] != 2'b00;
      rd_from_comma = 0;
      decode();
    end
  endfunction

  function void decode();
    bit rd_in = rd;
    dec_result_t r = dec8b10b(shift, rd);
    bit error = r.code_err || r.disp_err;
    char_index++;
    if (r.code_err) code_errors++;
    if (r.disp_err) disp_errors++;
    if (!verdict_is_clean(shift, rd_in)) ambiguous++;
    note_clean(r, edges[9] - 1, shift);

    if (!locked) begin
      if (error) commas = 0;
      else if (is_comma(shift)) begin
        commas++;
        if (commas >= lock_commas_of(lock_cfg)) begin
          locked = 1;
          window_open = 0;
        end
      end
      return;
    end

    if (window_open && char_index >= window_start + lock_window_of(lock_cfg)) window_open = 0;
    if (error) begin
      if (!window_open) begin
        window_open = 1;
        window_start = char_index;
        window_count = 0;
      end
      window_count++;
      if (window_count >= lock_errors_of(lock_cfg)) begin
        if (frame && in_group && r.code_err) field_errors++;
        lose_lock();
        return;
      end
    end

    char_log.push_back('{arrival: edges[9], code_err: r.code_err, k: r.k, data: r.data,
                         after_lock: relocked});
    relocked = 0;
    if (prbs_check) check_prbs(r);
    if (frame) take_char(r);
  endfunction

  // Loss of lock restarts the picker and the word alignment
  function void lose_lock();
    lock_losses++;
    if (frame && in_packet) aborts++;
    in_packet = 0;
    in_group = 0;
    locked = 0;
    aligned = 0;
    old_left = 0;
    seeded = 0;
    relocked = 1;
    placed = 0;
    commas = 0;
    window_open = 0;
  endfunction

  function logic [7:0] next_byte(ref logic [6:0] state);
    logic [7:0] value;
    for (int i = 7; i >= 0; i--) begin
      value[i] = state[5] ^ state[6];
      state = {state[5:0], value[i]};
    end
    return value;
  endfunction

  // Seeded from a data character, and again from the first one after a
  // relock. A character with 4 or more wrong bits counts them all and reseeds.
  // A code error advances the sequence and counts nothing. K-characters carry
  // no sequence bits.
  function void check_prbs(dec_result_t r);
    logic [7:0] expected;
    int wrong = 0;
    if (r.code_err) begin
      if (seeded) void'(next_byte(history));
      return;
    end
    if (r.k) return;
    if (!seeded) begin
      seeded = 1;
      history = r.data[6:0];
      return;
    end
    expected = next_byte(history);
    for (int i = 0; i < 8; i++) wrong += int'(expected[i] != r.data[i]);
    prbs_errors += wrong;
    if (wrong >= 4) begin
      reseeds++;
      history = r.data[6:0];
    end
  endfunction

  function void arm_prbs(bit on);
    prbs_check = on;
    seeded = 0;
  endfunction

  function void restart_run();
    run_active = 0;
    run_start = -1;
    run_end = -1;
    since_idle = -1;
    consistent = 0;
    last_data_commit = -1;
  endfunction

  // PRBS bit errors a checker running from edge `from` to edge `to` counts
  function int replay(longint from, longint to);
    bit replay_seeded = 0;
    logic [6:0] state;
    int errors = 0;
    foreach (char_log[i]) begin
      automatic logic [7:0] expected;
      automatic int wrong = 0;
      if (char_log[i].arrival < from || char_log[i].arrival >= to) continue;
      if (char_log[i].after_lock) replay_seeded = 0;
      if (char_log[i].code_err) begin
        if (replay_seeded) void'(next_byte(state));
        continue;
      end
      if (char_log[i].k) continue;
      if (!replay_seeded) begin
        replay_seeded = 1;
        state = char_log[i].data[6:0];
        continue;
      end
      expected = next_byte(state);
      for (int b = 0; b < 8; b++) wrong += int'(expected[b] != char_log[i].data[b]);
      errors += wrong;
      if (wrong >= 4) state = char_log[i].data[6:0];
    end
    return errors;
  endfunction

  // Runs of the test-mode stream on a clean transmitter pin: PRBS data in
  // sequence and IDLE every 16th character
  function void note_clean(dec_result_t r, longint commit, logic [9:0] code);
    bit fits;
    bit idle = r.k && !r.code_err && r.data == NBK_K_IDLE;
    bit data_fits = 0;
    if (!r.k && !r.code_err && !r.disp_err && seeded && prbs_check) begin
      logic [6:0] state = history;
      data_fits = next_byte(state) == r.data;
    end
    fits = data_fits || (idle && (!strict_idle || since_idle < 0 || since_idle == 15));
    // Two zero bytes also fit (the all-zero state), so a packet after the end
    // could pass for the sequence: only characters inside a run count
    if (data_fits && run_active) last_data_commit = commit;
    if (fits && consistent == 0) streak_start = commit;
    consistent = fits ? consistent + 1 : 0;
    if (run_active && !fits) begin
      run_active = 0;
      run_end = commit;
    end
    if (!run_active && consistent >= 20) begin
      run_active = 1;
      if (run_start < 0) run_start = streak_start;
    end
    if (idle) since_idle = 0;
    else if (since_idle >= 0) since_idle++;
    last_commit = commit;
    last_code = code;
    log_commit[chars_seen % 64] = commit;
    log_code[chars_seen % 64] = code;
    chars_seen++;
  endfunction

  function void take_char(dec_result_t r);
    if (in_group) begin
      if (r.k || r.code_err) begin
        field_errors++;
        in_group = 0;
      end else begin
        group_field[group_count] = r.data;
        group_count++;
        if (group_count == NBK_FIELD_CHARS) begin
          in_group = 0;
          if (field_crc(group_k, group_field[0], group_field[1], group_field[2]) != group_field[3])
            field_errors++;
        end
        return;
      end
    end

    if (r.code_err) begin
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
        end
        NBK_K_SOP_HIT, NBK_K_SOP_TAG, NBK_K_SOP_CTRL: begin
          if (in_packet) aborts++;
          in_packet = 1;
          packet_kind = r.data == NBK_K_SOP_HIT ? NBK_KIND_HIT :
                        r.data == NBK_K_SOP_TAG ? NBK_KIND_TAG : NBK_KIND_CTRL;
          packet_bytes = 0;
        end
        NBK_K_IDLE, 8'hFC: begin
          if (in_packet) aborts++;
          in_packet = 0;
        end
        default: ;
      endcase
      return;
    end

    if (!in_packet) return;
    packet_bits = {packet_bits[55:0], r.data};
    packet_bytes++;
    if (packet_bytes == 8) begin
      rx_packet_t p;
      in_packet = 0;
      p.kind = packet_kind;
      p.bits = packet_bits;
      p.when = edges[9];
      p.crc_ok = packet_crc(packet_kind, packet_bits) == packet_bits[7:0];
      if (p.crc_ok) packets++;
      else crc_errors++;
      if (log_packets) packet_log.push_back(p);
    end
  endfunction

  // Codes of the characters ahead on a clean test-mode stream; ahead[0] is the
  // last character seen. Returns 0 while the stream is not yet predictable.
  function bit predict(int count, output logic [9:0] ahead [16], output bit rd_ahead [16]);
    logic [6:0] state = history;
    bit rd_next = rd;
    int slot = since_idle;
    if (!run_active || !seeded || since_idle < 0 || count > 15) return 0;
    ahead[0] = last_code;
    rd_ahead[0] = rd;
    for (int i = 1; i <= count; i++) begin
      rd_ahead[i] = rd_next;
      if (slot == 15) begin
        ahead[i] = enc8b10b(NBK_K_IDLE, 1'b1, rd_next);
        slot = 0;
      end else begin
        ahead[i] = enc8b10b(next_byte(state), 1'b0, rd_next);
        slot++;
      end
    end
    return 1;
  endfunction

  // Code sent at a commit edge, from the last 64 characters
  function bit code_at(longint commit, output logic [9:0] code);
    for (int i = 0; i < 64; i++)
      if (log_commit[i] == commit) begin
        code = log_code[i];
        return 1;
      end
    return 0;
  endfunction
endclass

// -------------------------------------------------------------------
// Watchers on every line of the tile
// -------------------------------------------------------------------

line_watch rx_watch [MAX_LINES];
line_watch tx_watch [MAX_LINES];
int watched [$];
bit watching = 0;

// Chip at the output of a line, -1 for the controller
function automatic int receiving_chip(int line);
  if (line == LINE_CTL_UP) return -1;
  if (line == LINE_CTL_DOWN) return ROOT;
  return line / 4;
endfunction

function automatic logic line_output(int line);
  if (line == LINE_CTL_UP) return ctl_rx;
  if (line == LINE_CTL_DOWN) return link_rx[ROOT][CTL_PORT];
  return link_rx[line / 4][line % 4];
endfunction

function automatic logic line_input(int line);
  if (line == LINE_CTL_UP) return link_tx[ROOT][CTL_PORT];
  if (line == LINE_CTL_DOWN) return ctl_tx;
  return link_tx[neighbour(line / 4, line % 4)][(line % 4 + 2) % 4];
endfunction

initial begin
  forever begin
    @(posedge clk);
    if (watching) begin
      automatic longint when = now_edge();
      foreach (watched[i]) begin
        if (model != null && receiving_chip(watched[i]) >= 0)
          rx_watch[watched[i]].lock_cfg = model.regs[receiving_chip(watched[i])][NBK_REG_LOCK_CFG];
        rx_watch[watched[i]].sample(line_output(watched[i]), when);
        tx_watch[watched[i]].sample(line_input(watched[i]), when);
      end
    end
  end
end

function automatic string line_name(int line);
  if (line == LINE_CTL_UP) return "controller <- chip 0";
  if (line == LINE_CTL_DOWN) return $sformatf("chip %0d port %0d <- controller", ROOT, CTL_PORT);
  return $sformatf("chip %0d port %0d <- chip %0d", line / 4, line % 4, neighbour(line / 4, line % 4));
endfunction

task automatic start_watches();
  /*verilator no_inline_task*/
  int lines [$];
  foreach (link_a[i]) begin
    lines.push_back(link_a[i]);
    lines.push_back(link_b[i]);
  end
  watch_lines(lines);
endtask

task automatic watch_lines(int lines [$]);
  /*verilator no_inline_task*/
  watched = lines;
  foreach (watched[i]) begin
    rx_watch[watched[i]] = new($sformatf("%s, receiver side", line_name(watched[i])));
    tx_watch[watched[i]] = new($sformatf("%s, transmitter side", line_name(watched[i])));
  end
  watching = 1;
  wait_cycles(1500);
  foreach (watched[i])
    check(rx_watch[watched[i]].locked && tx_watch[watched[i]].locked,
          $sformatf("ports: the watchers of %s did not lock", line_name(watched[i])));
endtask

function automatic int watched_lock_losses(int line);
  return rx_watch[line].lock_losses;
endfunction

// Lines between two chips
function automatic bit is_chip_line(int line);
  return line != LINE_CTL_UP && line != LINE_CTL_DOWN;
endfunction

// -------------------------------------------------------------------
// Every error counter of every port against the watcher of its line
// -------------------------------------------------------------------

typedef struct {
  int code_errors;
  int disp_errors;
  int ambiguous;
  int crc_errors;
  int field_errors;
  int aborts;
  int lock_losses;
} watch_counts_t;

watch_counts_t counts_base [MAX_LINES];

// PRBS bit errors since the last clear, from each port's own test-mode windows
int prbs_expected [CHIPS][4];

function automatic watch_counts_t counts_of(int line);
  line_watch w = rx_watch[line];
  return '{code_errors: w.code_errors, disp_errors: w.disp_errors, ambiguous: w.ambiguous,
           crc_errors: w.crc_errors, field_errors: w.field_errors, aborts: w.aborts,
           lock_losses: w.lock_losses};
endfunction

function automatic void mark_counts();
  foreach (watched[i]) counts_base[watched[i]] = counts_of(watched[i]);
endfunction

localparam int PORT_COUNTERS = 7;
localparam logic [3:0] COUNTER_INDEX [PORT_COUNTERS] = '{
  NBK_PREG_CODE_ERR, NBK_PREG_DISP_ERR, NBK_PREG_CRC_ERR, NBK_PREG_FIELD_ERR,
  NBK_PREG_PRBS_ERR, NBK_PREG_ABORT, NBK_PREG_LOCK_LOSS
};

function automatic string counter_name(int c);
  case (c)
    0: return "CODE_ERR";
    1: return "DISP_ERR";
    2: return "CRC_ERR";
    3: return "FIELD_ERR";
    4: return "PRBS_ERR";
    5: return "ABORT";
    default: return "LOCK_LOSS";
  endcase
endfunction

// Values of the watcher of the line into chip k's port p since the mark
function automatic void expected_counts(int k, int p, output int values [PORT_COUNTERS],
                                        output bit split);
  int line = line_into(k, p);
  watch_counts_t now_counts = counts_of(line);
  watch_counts_t base = counts_base[line];
  values[0] = now_counts.code_errors - base.code_errors;
  values[1] = now_counts.disp_errors - base.disp_errors;
  values[2] = now_counts.crc_errors - base.crc_errors;
  values[3] = now_counts.field_errors - base.field_errors;
  values[4] = prbs_expected[k][p];
  values[5] = now_counts.aborts - base.aborts;
  values[6] = now_counts.lock_losses - base.lock_losses;
  split = now_counts.ambiguous == base.ambiguous;
endfunction

int counter_value [CHIPS][4][PORT_COUNTERS];

// A port's checker runs while the port is in PRBS. Its window is taken from the
// port's own transmitter: from the IDLE that starts the mode (two characters
// before the run of sequence characters that the watcher recognises) to the
// first character after it.
function automatic int prbs_window_errors(int k, int p, string what);
  int out = line_into(neighbour(k, p), (p + 2) % 4);
  longint from = tx_watch[out].run_start - 2 * NBK_CLOCKS_PER_CHAR;
  longint to = tx_watch[out].run_end;
  check(tx_watch[out].run_start >= 0 && to >= 0,
        $sformatf("%s: chip %0d port %0d sent no complete PRBS run (start %0d, end %0d)", what, k, p,
                  tx_watch[out].run_start, to));
  if (tx_watch[out].run_start < 0 || to < 0) return 0;
  return rx_watch[line_into(k, p)].replay(from, to);
endfunction

// Reads every counter of every connected port in one batch and compares it
// with the line watcher. Where the watcher saw a code whose code and
// disparity verdicts depend on how the sub-blocks are checked, only their sum
// is compared.
task automatic check_port_counters(string what);
  /*verilator no_inline_task*/
  command_t commands [$];
  for (int k = 0; k < CHIPS; k++)
    for (int p = 0; p < 4; p++) begin
      if (!connected_ports(k)[p]) continue;
      for (int i = 0; i < PORT_COUNTERS; i++)
        commands.push_back(make_cmd(k, 0, port_reg(p, COUNTER_INDEX[i]), 0));
    end
  run_batch(commands);
  foreach (commands[i]) begin
    automatic int k = commands[i].k;
    automatic int p = (int'(commands[i].addr) - int'(NBK_REG_PORT_BASE)) / NBK_PORT_REG_STRIDE;
    automatic int c = i % PORT_COUNTERS;
    check(commands[i].ok && !commands[i].error,
          $sformatf("%s: chip %0d port %0d %s read failed", what, k, p, counter_name(c)));
    counter_value[k][p][c] = int'(commands[i].value);
  end
  for (int k = 0; k < CHIPS; k++)
    for (int p = 0; p < 4; p++) begin
      automatic int expected [PORT_COUNTERS];
      automatic bit split;
      if (!connected_ports(k)[p]) continue;
      expected_counts(k, p, expected, split);
      $display("%s: chip %0d port %0d reads code %0d disp %0d crc %0d field %0d prbs %0d abort %0d lock loss %0d; watcher %0d %0d %0d %0d %0d %0d %0d",
               what, k, p, counter_value[k][p][0], counter_value[k][p][1], counter_value[k][p][2],
               counter_value[k][p][3], counter_value[k][p][4], counter_value[k][p][5],
               counter_value[k][p][6], expected[0], expected[1], expected[2], expected[3],
               expected[4], expected[5], expected[6]);
      for (int c = 0; c < PORT_COUNTERS; c++) begin
        if (!split && c < 2) continue;
        check(counter_value[k][p][c] == expected[c],
              $sformatf("%s: chip %0d port %0d %s reads %0d, the watcher of %s counts %0d", what,
                        k, p, counter_name(c), counter_value[k][p][c], line_name(line_into(k, p)),
                        expected[c]));
      end
      if (!split)
        check(counter_value[k][p][0] + counter_value[k][p][1] == expected[0] + expected[1],
              $sformatf("%s: chip %0d port %0d CODE_ERR + DISP_ERR reads %0d, the watcher counts %0d",
                        what, k, p, counter_value[k][p][0] + counter_value[k][p][1],
                        expected[0] + expected[1]));
    end
endtask

task automatic clear_all_counters();
  /*verilator no_inline_task*/
  command_t commands [$];
  for (int k = 0; k < CHIPS; k++) commands.push_back(make_cmd(k, 1, NBK_REG_ACTION, 32'h10));
  run_batch(commands);
  mark_counts();
  foreach (prbs_expected[k, p]) prbs_expected[k][p] = 0;
endtask

// -------------------------------------------------------------------
// Flips placed on a test-mode stream
// -------------------------------------------------------------------

// Flips one bit of a character a few ahead on the line, of the wanted class,
// chosen from the clean stream so that it forms no comma; then checks that
// the character it hit was the one predicted
task automatic place_flip(int line, int wanted, string what);
  /*verilator no_inline_task*/
  logic [9:0] ahead [16];
  bit rd_ahead [16];
  longint target;
  logic [9:0] sent;
  int position = -1;
  int m;
  int flipped_before = line_flipped[line];
  line_watch w = tx_watch[line];
  longint started = now_edge();
  while (position < 0) begin
    if (now_edge() - started > 4000) begin
      fail($sformatf("%s: no flip of class %0d could be placed on %s", what, wanted, line_name(line)));
      return;
    end
    @(posedge clk);
    if (!w.predict(8, ahead, rd_ahead)) continue;
    for (m = 3; m < 7; m++) begin
      position = pick_flip(ahead[m-1], ahead[m], ahead[m+1], 1, rd_ahead[m], wanted,
                           $urandom_range(0, 9));
      if (position >= 0) break;
    end
    if (position < 0) wait_cycles(NBK_CLOCKS_PER_CHAR);
  end
  target = w.last_commit + longint'(m * NBK_CLOCKS_PER_CHAR);
  line_flip_at[line] = target + longint'(position * NBK_CLOCKS_PER_BIT);
  while (now_edge() < target + 3 * NBK_CLOCKS_PER_CHAR) @(posedge clk);
  check(line_flipped[line] == flipped_before + 1,
        $sformatf("%s: the flip on %s was not applied", what, line_name(line)));
  check(w.code_at(target, sent) && sent == ahead[m],
        $sformatf("%s: the flip of class %0d on %s hit %b at edge %0d, predicted %b", what, wanted,
                  line_name(line), sent, target, ahead[m]));
endtask

localparam int FLIP_SPACING = 4000;
int flip_series_done = 0;

// Flips of the given classes on one line, spaced so that fewer than
// LOCK_CFG.errors fall into one lock window
task automatic flip_series(int line, int classes [$], string what);
  /*verilator no_inline_task*/
  foreach (classes[i]) begin
    wait_cycles(FLIP_SPACING);
    place_flip(line, classes[i], what);
  end
  flip_series_done++;
endtask


task automatic flip_lines(int lines [$], int classes [$], string what);
  /*verilator no_inline_task*/
  flip_series_done = 0;
  foreach (lines[i]) begin
    automatic int line = lines[i];
    fork
      flip_series(line, classes, what);
    join_none
  end
  while (flip_series_done < lines.size()) @(posedge clk);
endtask

// -------------------------------------------------------------------
// Port modes set by a schedule, each ending by itself
// -------------------------------------------------------------------

typedef struct {
  int k;
  logic [31:0] port_mode;
  bit reply_waits;      // the reply needs a port that the write puts in a test mode
  longint end_at;       // the mode should end at this edge
  longint sent;
  longint bound;        // the write is executed by this edge
  bit reply_lost;       // the reply reaches a parent port still in PRBS
  longint parent_end_at;
} mode_write_t;

// Settling after a write: the command crosses at most two hops, and a forwarded
// command must have left a port before that port enters a test mode
localparam int WRITE_SETTLE = 2500;

// A reply that waits for its chip's own test mode leaves when that mode ends.
// If the parent's port toward the chip is in PRBS until later, the reply
// reaches a receiver that passes its characters only to the PRBS checker.
function automatic void mark_lost_replies(ref mode_write_t writes [$]);
  foreach (writes[i]) begin
    automatic int k = writes[i].k;
    writes[i].reply_lost = 0;
    if (!writes[i].reply_waits || k == ROOT) continue;
    foreach (writes[j])
      if (writes[j].k == parent[k] &&
          writes[j].port_mode[2 * parent_port[k] +: 2] == NBK_PORT_MODE_PRBS &&
          writes[j].end_at > writes[i].end_at) begin
        writes[i].reply_lost = 1;
        writes[i].parent_end_at = writes[j].end_at;
      end
  end
endfunction

// The watcher of the line logs every packet from now on
function automatic void log_line(int line);
  rx_watch[line].packet_log.delete();
  rx_watch[line].log_packets = 1;
endfunction

// The reply of chip k to its write of addr went out on `line` and reached
// the far end before `earliest_end`, the earliest end of the far port's PRBS
function automatic void expect_reply_lost_in_prbs(int k, int line, logic [7:0] addr,
                                                  longint earliest_end, string what);
  int seen = 0;
  rx_watch[line].log_packets = 0;
  foreach (rx_watch[line].packet_log[i]) begin
    automatic rx_packet_t p = rx_watch[line].packet_log[i];
    if (!p.crc_ok || p.kind != NBK_KIND_CTRL ||
        p.bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] != NBK_SUB_REPLY ||
        p.bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] != model.chip_id[k] ||
        p.bits[NBK_REPLY_ADDR_HI:NBK_REPLY_ADDR_LO] != addr)
      continue;
    seen++;
    check(p.when < earliest_end,
          $sformatf("%s: chip %0d reply to register %02h reached %s at edge %0d, the far port may have left PRBS at %0d",
                    what, k, addr, line_name(line), p.when, earliest_end));
  end
  check(seen == 1, $sformatf("%s: %0d replies of chip %0d to register %02h on %s, expected the one lost in PRBS",
                             what, seen, k, addr, line_name(line)));
endfunction

function automatic void check_lost_replies(ref mode_write_t writes [$], input string what);
  foreach (writes[i])
    if (writes[i].reply_lost)
      expect_reply_lost_in_prbs(writes[i].k, up_line_of(writes[i].k), NBK_REG_PORT_MODE,
                                writes[i].parent_end_at, what);
endfunction

// PORT_TEST_TIME of every chip in the schedule first, then each PORT_MODE
// write in order, so that every mode ends near its own end_at
task automatic apply_modes(ref mode_write_t writes [$]);
  /*verilator no_inline_task*/
  command_t commands [$];
  longint start = now_edge() + 6000;
  mark_lost_replies(writes);
  foreach (writes[i]) begin
    automatic longint at = start + longint'(i * WRITE_SETTLE);
    commands.push_back(make_cmd(writes[i].k, 1, NBK_REG_PORT_TEST_TIME, 32'(writes[i].end_at - at)));
  end
  run_batch(commands);
  foreach (writes[i]) begin
    automatic longint at = start + longint'(i * WRITE_SETTLE);
    check(now_edge() < at, "ports: the test-time writes took too long for the schedule");
    while (now_edge() < at) @(posedge clk);
    writes[i].sent = now_edge();
    if (writes[i].reply_lost) begin
      log_line(up_line_of(writes[i].k));
      send_unanswered(make_cmd(writes[i].k, 1, NBK_REG_PORT_MODE, writes[i].port_mode));
      writes[i].bound = writes[i].sent + WRITE_SETTLE;
    end else if (writes[i].reply_waits) begin
      send_only(writes[i].k, NBK_REG_PORT_MODE, writes[i].port_mode);
      writes[i].bound = writes[i].sent + WRITE_SETTLE;
    end else begin
      command_t one [$];
      one.push_back(make_cmd(writes[i].k, 1, NBK_REG_PORT_MODE, writes[i].port_mode));
      run_batch(one);
      check(one[0].ok && one[0].value == writes[i].port_mode,
            $sformatf("ports: chip %0d PORT_MODE write replied %08h", writes[i].k, one[0].value));
      writes[i].bound = now_edge();
    end
  end
endtask

// The test-mode stream a port sent ends within a character of PORT_TEST_TIME
// after its write; `loop` ends are timed by the last data character they return
function automatic void check_mode_end(mode_write_t w, int p, bit loop, string what);
  int line = line_into(neighbour(w.k, p), (p + 2) % 4);
  longint seen = loop ? tx_watch[line].last_data_commit : tx_watch[line].run_end;
  longint low = w.end_at - 2 * NBK_CLOCKS_PER_CHAR;
  longint high = w.end_at + (w.bound - w.sent) + 2 * NBK_CLOCKS_PER_CHAR;
  $display("%s: chip %0d port %0d left its test mode at edge %0d, expected %0d to %0d", what, w.k,
           p, seen, low, high);
  check(seen >= low && seen <= high,
        $sformatf("%s: chip %0d port %0d left its test mode at edge %0d, expected %0d to %0d", what,
                  w.k, p, seen, low, high));
endfunction

function automatic logic [31:0] mode_bits(logic [3:0] ports, logic [1:0] mode);
  logic [31:0] bits = '0;
  for (int p = 0; p < 4; p++) if (ports[p]) bits |= 32'(mode) << (2 * p);
  return bits;
endfunction

// Chip-to-chip ports of chip k
function automatic logic [3:0] chip_ports(int k);
  logic [3:0] ports = '0;
  for (int p = 0; p < 4; p++) ports[p] = neighbour(k, p) >= 0;
  return ports;
endfunction

// -------------------------------------------------------------------
// PRBS on every chip-to-chip link: both ends, then each end alone
// -------------------------------------------------------------------

// Chips deepest first, so that a write still passes its parent's ports
function automatic void deepest_first(ref int order [$]);
  order.delete();
  for (int i = bfs_order.size() - 1; i >= 0; i--) order.push_back(bfs_order[i]);
endfunction

task automatic prbs_phase(int phase, string what);
  /*verilator no_inline_task*/
  mode_write_t writes [$];
  int order [$];
  int flip_on [$];
  longint first_end;
  deepest_first(order);

  // Phase 0 puts every chip-to-chip port in PRBS. Phase 1 puts the lower-numbered
  // chip's port of every link in PRBS and phase 2 the higher-numbered one's.
  foreach (order[i]) begin
    automatic int k = order[i];
    automatic logic [3:0] ports = '0;
    automatic mode_write_t w;
    for (int p = 0; p < 4; p++) begin
      automatic int j = neighbour(k, p);
      if (j < 0) continue;
      if (phase == 0 || (phase == 1 && k < j) || (phase == 2 && k > j)) ports[p] = 1;
    end
    if (ports == 0) continue;
    w.k = k;
    w.port_mode = mode_bits(ports, NBK_PORT_MODE_PRBS);
    w.reply_waits = k != ROOT && ports[up_port[k]];
    writes.push_back(w);
  end

  // A parent leaves PRBS before its children, so that no checker still running
  // sees the packets a chip sends once it is back in normal mode
  first_end = now_edge() + 6000 + longint'(writes.size() * WRITE_SETTLE) + 4000 + 4 * FLIP_SPACING + 8000;
  foreach (writes[i]) writes[i].end_at = first_end + longint'(3000 * depth[writes[i].k]);

  foreach (watched[i]) begin
    tx_watch[watched[i]].arm_prbs(1);
    tx_watch[watched[i]].restart_run();
  end
  apply_modes(writes);

  // Flips of every class on every line that carries PRBS
  foreach (watched[i]) begin
    automatic int line = watched[i];
    automatic int from;
    if (!is_chip_line(line)) continue;
    from = neighbour(line / 4, line % 4);
    foreach (writes[w]) if (writes[w].k == from && writes[w].port_mode[2 * ((line % 4 + 2) % 4) +: 2] == NBK_PORT_MODE_PRBS) flip_on.push_back(line);
  end
  wait_cycles(4000);
  flip_lines(flip_on, '{FLIP_SUBSTITUTE, FLIP_DISPARITY, FLIP_CODE, FLIP_SUBSTITUTE}, what);
  foreach (flip_on[i]) begin
    check(tx_watch[flip_on[i]].run_end < 0,
          $sformatf("%s: the PRBS stream on %s ended before its flips were done", what,
                    line_name(flip_on[i])));
  end

  // Every mode ends by itself
  while (now_edge() < first_end + longint'(3000 * depth_max()) + 3000) @(posedge clk);
  check_lost_replies(writes, what);
  foreach (writes[i])
    for (int p = 0; p < 4; p++)
      if (writes[i].port_mode[2 * p +: 2] == NBK_PORT_MODE_PRBS) begin
        automatic int errors = prbs_window_errors(writes[i].k, p, what);
        automatic int line = line_into(writes[i].k, p);
        check_mode_end(writes[i], p, 0, what);
        prbs_expected[writes[i].k][p] += errors;
        // Where the far end sent PRBS too, the flips must have cost bits
        if (phase == 0)
          check(errors > 0, $sformatf("%s: the flips on %s gave no PRBS error at all", what,
                                      line_name(line)));
      end
endtask

task automatic test_ports_prbs();
  /*verilator no_inline_task*/
  clear_all_counters();
  for (int phase = 0; phase < 3; phase++) begin
    automatic string what = phase == 0 ? "PRBS on both ends" :
                            phase == 1 ? "PRBS on the lower-numbered end" :
                                         "PRBS on the higher-numbered end";
    prbs_phase(phase, what);
    // Replies held by the test modes are out by now
    wait_cycles(4000);
    take_written_replies(BATCH_BASE_CYCLES, what);
    check_port_counters(what);
  end

  // Normal traffic on every link of the tree again, checked against the model
  model.start_window();
  sync_tile();
  begin
    automatic longint base = now_edge() + 500;
    random_hits(8, base, 4000);
    while (now_edge() < base + 4500) @(posedge clk);
  end
  check_window("after PRBS", 2048);
  expect_status_locked("after PRBS");
endtask

// Every chip-to-chip port is locked again
task automatic expect_status_locked(string what);
  /*verilator no_inline_task*/
  command_t commands [$];
  for (int k = 0; k < CHIPS; k++) commands.push_back(make_cmd(k, 0, NBK_REG_STATUS, 0));
  run_batch(commands);
  foreach (commands[i])
    check(commands[i].ok && (commands[i].value[3:0] & connected_ports(commands[i].k)) ==
                            connected_ports(commands[i].k),
          $sformatf("%s: chip %0d STATUS %08h, expected every connected port locked", what,
                    commands[i].k, commands[i].value));
endtask

// -------------------------------------------------------------------
// Loopback between chips and on the controller's link
// -------------------------------------------------------------------

// One tree link (the child loops back, its parent sends PRBS) and every link
// outside the tree (the higher-numbered chip loops back)
task automatic test_ports_loopback();
  /*verilator no_inline_task*/
  mode_write_t writes [$];
  int loop_chip [$];
  int loop_port [$];
  int prbs_chip [$];
  int prbs_port [$];
  int back_lines [$];
  int out_lines [$];
  longint first_end;
  clear_all_counters();

  for (int k = 0; k < CHIPS; k++)
    for (int p = 0; p < 4; p++) begin
      automatic int j = neighbour(k, p);
      if (j < 0 || j < k) continue;
      if (parent[j] == k && loop_chip.size() > 0) continue;
      if (parent[j] != k && parent[k] == j) continue;
      loop_chip.push_back(j);
      loop_port.push_back((p + 2) % 4);
      prbs_chip.push_back(k);
      prbs_port.push_back(p);
    end

  // Loop ends first, deepest first. The loop ends also leave their mode first,
  // so that the last sequence character they return times their end.
  first_end = now_edge() + 6000 + longint'(2 * loop_chip.size() * WRITE_SETTLE) + 4000 +
              6 * FLIP_SPACING + 10000;
  foreach (loop_chip[i]) begin
    automatic mode_write_t w;
    w.k = loop_chip[i];
    w.port_mode = mode_bits(4'b1 << loop_port[i], NBK_PORT_MODE_LOOPBACK);
    w.reply_waits = loop_chip[i] != ROOT && loop_port[i] == up_port[loop_chip[i]];
    w.end_at = first_end;
    writes.push_back(w);
    out_lines.push_back(line_into(loop_chip[i], loop_port[i]));
    back_lines.push_back(line_into(prbs_chip[i], prbs_port[i]));
  end
  foreach (prbs_chip[i]) begin
    automatic mode_write_t w;
    w.k = prbs_chip[i];
    w.port_mode = mode_bits(4'b1 << prbs_port[i], NBK_PORT_MODE_PRBS);
    w.reply_waits = prbs_chip[i] != ROOT && prbs_port[i] == up_port[prbs_chip[i]];
    w.end_at = first_end + 4000;
    writes.push_back(w);
  end

  // A looped command would not pass a loop end, so deeper chips are written first
  for (int i = 1; i < writes.size(); i++)
    for (int j = i; j > 0; j--) begin
      automatic mode_write_t swap;
      if (writes[j].end_at != writes[j-1].end_at || depth[writes[j].k] <= depth[writes[j-1].k]) break;
      swap = writes[j];
      writes[j] = writes[j-1];
      writes[j-1] = swap;
    end
  foreach (watched[i]) begin
    tx_watch[watched[i]].arm_prbs(1);
    tx_watch[watched[i]].restart_run();
  end
  foreach (out_lines[i]) rx_watch[out_lines[i]].frame = 0;
  foreach (back_lines[i]) tx_watch[back_lines[i]].strict_idle = 0;
  apply_modes(writes);
  wait_cycles(4000);

  // Flips toward the loop, then on the way back
  flip_lines(out_lines, '{FLIP_SUBSTITUTE, FLIP_DISPARITY, FLIP_CODE}, "loopback, toward the loop");
  wait_cycles(2000);
  flip_lines(back_lines, '{FLIP_SUBSTITUTE, FLIP_DISPARITY, FLIP_CODE}, "loopback, on the way back");

  while (now_edge() < first_end + 4000 + 3000) @(posedge clk);
  check_lost_replies(writes, "loopback");
  take_written_replies(BATCH_BASE_CYCLES, "loopback");
  foreach (out_lines[i]) rx_watch[out_lines[i]].frame = 1;
  foreach (writes[i]) begin
    for (int p = 0; p < 4; p++) begin
      if (writes[i].port_mode[2 * p +: 2] == NBK_PORT_MODE_PRBS) check_mode_end(writes[i], p, 0, "loopback");
      if (writes[i].port_mode[2 * p +: 2] == NBK_PORT_MODE_LOOPBACK) check_mode_end(writes[i], p, 1, "loopback");
    end
  end
  foreach (prbs_chip[i]) begin
    automatic int errors = prbs_window_errors(prbs_chip[i], prbs_port[i], "loopback");
    prbs_expected[prbs_chip[i]][prbs_port[i]] += errors;
    check(errors > 0, $sformatf("loopback: the flips gave no PRBS error on %s",
                                line_name(back_lines[i])));
    tx_watch[back_lines[i]].strict_idle = 1;
  end
  wait_cycles(4000);
  check_port_counters("loopback between chips");

  // The controller's link: what the controller sends comes back unchanged
  begin
    automatic longint sent = now_edge();
    automatic int test_time = 12000;
    automatic logic [63:0] packets [$];
    automatic line_watch w = rx_watch[LINE_CTL_UP];
    automatic logic [31:0] value;
    write_reg(ROOT, NBK_REG_PORT_TEST_TIME, 32'(test_time));
    sent = now_edge();
    send_only(ROOT, NBK_REG_PORT_MODE, mode_bits(4'b1 << CTL_PORT, NBK_PORT_MODE_LOOPBACK));
    wait_cycles(3000);
    rx_watch[LINE_CTL_DOWN].frame = 0;
    w.packet_log.delete();
    w.log_packets = 1;
    // The root's port returns these unread, so none is executed
    for (int i = 0; i < 6; i++) begin
      automatic command_t c = make_cmd(ROOT, 0, NBK_REG_SCRATCH, $urandom);
      automatic logic [63:0] bits = make_command(c.id, c.write, c.addr, c.data);
      packets.push_back(bits);
      expect_no_reply(c);
      u_ctl.send_packet(NBK_KIND_CTRL, bits);
    end
    wait_cycles(6 * NBK_CLOCKS_PER_PACKET + 1000);
    w.log_packets = 0;
    check(w.packet_log.size() == packets.size(),
          $sformatf("loopback: %0d of %0d packets came back to the controller", w.packet_log.size(),
                    packets.size()));
    for (int i = 0; i < w.packet_log.size() && i < packets.size(); i++)
        check(w.packet_log[i].crc_ok && w.packet_log[i].kind == NBK_KIND_CTRL &&
              w.packet_log[i].bits == packets[i],
              $sformatf("loopback: packet %0d came back as %s, sent %s", i,
                        packet_str(w.packet_log[i].kind, w.packet_log[i].bits),
                        packet_str(NBK_KIND_CTRL, packets[i])));
    while (now_edge() < sent + test_time + 3000) @(posedge clk);
    take_written_replies(BATCH_BASE_CYCLES, "loopback on the controller's link");
    rx_watch[LINE_CTL_DOWN].frame = 1;
    read_one(ROOT, NBK_REG_ID_CODE, value);
    check(value == NBK_ID_CODE_VALUE,
          $sformatf("loopback: the root is unreachable after its test time, ID_CODE %08h", value));
  end

  model.start_window();
  sync_tile();
  begin
    automatic longint base = now_edge() + 500;
    random_hits(8, base, 4000);
    while (now_edge() < base + 4500) @(posedge clk);
  end
  check_window("after loopback", 2048);
  expect_status_locked("after loopback");
endtask

// -------------------------------------------------------------------
// Error counters under injected errors in mid-traffic
// -------------------------------------------------------------------

// One flip of a class in the next packet or field group the controller sends
task automatic controller_flip(int wanted, bit in_group, int index);
  /*verilator no_inline_task*/
  int done = u_ctl.flips_done;
  u_ctl.flip_in_group = in_group;
  u_ctl.flip_char = index;
  u_ctl.flip_class = wanted;
  if (in_group) begin
    // The root probes the controller, whose PROBE_REPLY carries the flip
    send_only(ROOT, NBK_REG_ACTION, 32'b1 << CTL_PORT);
  end else begin
    // The flip costs the command its CRC or cuts it, so the root drops it unanswered
    send_unanswered(make_cmd(ROOT, 1, NBK_REG_SCRATCH, $urandom));
  end
  wait_cycles(FLIP_SPACING);
  check(u_ctl.flips_done == done + 1 && u_ctl.flip_class < 0,
        $sformatf("counters: the controller's flip of class %0d was not sent", wanted));
  u_ctl.flip_class = -1;
  take_written_replies(BATCH_BASE_CYCLES, "counters, controller flip");
endtask

task automatic test_ports_counters();
  /*verilator no_inline_task*/
  longint first;
  int cut_line = -1;
  clear_all_counters();

  // Traffic from every chip while the errors are injected
  model.start_window();
  sync_tile();
  first = now_edge() + 200;
  random_hits(30, first, 30000);
  wait_cycles(1000);

  // The controller's link: a bad CRC, a code error and a disparity error in
  // commands, and a bad field and a code error in PROBE_REPLY groups
  controller_flip(FLIP_SUBSTITUTE, 0, 2);
  controller_flip(FLIP_CODE, 0, 3);
  controller_flip(FLIP_DISPARITY, 0, 4);
  controller_flip(FLIP_SUBSTITUTE, 1, 0);
  controller_flip(FLIP_CODE, 1, 2);

  // A cut on a line outside the tree costs one loss of lock
  foreach (link_a[i]) begin
    automatic int a = link_a[i];
    if (!is_chip_line(a)) continue;
    if (parent[a / 4] != neighbour(a / 4, a % 4) && parent[neighbour(a / 4, a % 4)] != a / 4)
      cut_line = a;
  end
  if (cut_line >= 0) begin
    line_cut[cut_line] = 1;
    wait_cycles(2000);
    line_cut[cut_line] = 0;
    wait_cycles(3000);
  end

  drain();
  wait_cycles(NBK_ERR_HOLDOFF_CYCLES);
  void'(compare_all("counters"));
  check_port_counters("counters under injected errors");

  // What the injection alone decides
  begin
    automatic int root_line = line_into(ROOT, CTL_PORT);
    automatic int expected [PORT_COUNTERS];
    automatic bit split;
    expected_counts(ROOT, CTL_PORT, expected, split);
    check(expected[2] >= 1 && expected[3] == 2 && expected[5] >= 1 && expected[6] == 0,
          $sformatf("counters: the watcher of %s saw crc %0d field %0d abort %0d lock loss %0d for the injected errors",
                    line_name(root_line), expected[2], expected[3], expected[5], expected[6]));
    if (cut_line >= 0) begin
      expected_counts(cut_line / 4, cut_line % 4, expected, split);
      check(counter_value[cut_line / 4][cut_line % 4][6] == 1 && expected[6] == 1,
            $sformatf("counters: the cut of %s gave LOCK_LOSS %0d, the watcher %0d", line_name(cut_line),
                      counter_value[cut_line / 4][cut_line % 4][6], expected[6]));
    end else begin
      fail("counters: no line outside the tree to cut");
    end
  end

  // Cleared, and counted again from zero
  clear_all_counters();
  wait_cycles(2000);
  check_port_counters("counters after clear_counters");
  for (int k = 0; k < CHIPS; k++)
    for (int p = 0; p < 4; p++)
      for (int c = 0; c < PORT_COUNTERS; c++)
        if (connected_ports(k)[p])
          check(counter_value[k][p][c] == 0,
                $sformatf("counters: chip %0d port %0d %s reads %0d after clear_counters on a clean tile",
                          k, p, counter_name(c), counter_value[k][p][c]));
endtask

// -------------------------------------------------------------------
// One place that starts every test of this file
// -------------------------------------------------------------------

string ports_request = "";
bit ports_finished = 0;

task automatic run_ports_test(string name);
  /*verilator no_inline_task*/
  ports_request = name;
  while (!ports_finished) @(posedge clk);
endtask

initial begin
  while (ports_request == "") @(posedge clk);
  bring_up();
  start_watches();
  case (ports_request)
    "tile_ports_prbs": test_ports_prbs();
    "tile_ports_loopback": test_ports_loopback();
    "tile_ports_counters": test_ports_counters();
    default: fail($sformatf("unknown test %s", ports_request));
  endcase
  ports_finished = 1;
end
