// Transaction-level reference model of a tile and its scoreboard

// A cut line is held low, a dead link
bit line_cut [MAX_LINES];

typedef struct {
  int channel;
  longint when;
  int offset_ps;     // after rising edge `when`, -1 when not known
} disc_edge_t;

typedef struct {
  longint commit;
  logic [15:0] correction;
  logic [6:0] seq;
} sync_sent_t;

typedef struct {
  logic [6:0] id;
  longint moment;
  longint commit;
  logic [15:0] age;
} trig_sent_t;

typedef struct {
  longint from;      // the write was executed in a cycle from `from` to `to`
  longint to;
  logic [31:0] value;
} mode_change_t;

// One expected or observed packet toward the controller
typedef struct {
  logic [1:0] kind;
  logic [63:0] bits;
  int epoch;
  longint when;      // cycle of the discriminator edge, or of the event
  bit may_be_lost;
  int trig;          // full ID of the trigger a is_tagged hit counts for
  int format;        // format of the hit packet it came in, 0 for a single packet
  int entry;         // 1 or 2 for entry A or B of a pair, else 0
} record_t;

// One packet of a chip's own on its upstream line, with the arrival edge of
// its start-of-packet at the parent
typedef struct {
  logic [1:0] kind;
  logic [63:0] bits;
  longint when;
} sent_packet_t;

// Register map: access class, reset value and writable bits
typedef enum int {REG_NONE, REG_RW, REG_RO, REG_WO, REG_COUNTER} reg_access_t;

function automatic reg_access_t reg_access(logic [7:0] addr);
  if (addr >= NBK_REG_PORT_BASE && addr < NBK_REG_PORT_BASE + 4 * NBK_PORT_REG_STRIDE) begin
    case (addr[3:0])
      NBK_PREG_DELAY, NBK_PREG_DRIFT, NBK_PREG_FIFO_LEVEL: return REG_RO;
      default: return REG_COUNTER;
    endcase
  end
  if (addr >= NBK_REG_TRIM_BASE && addr < NBK_REG_TRIM_BASE + 8) return REG_RW;
  case (addr)
    NBK_REG_ID_CODE, NBK_REG_STATUS, NBK_REG_TIME, NBK_REG_LAST_DELTA: return REG_RO;
    NBK_REG_ACTION, NBK_REG_LINK_RESET: return REG_WO;
    NBK_REG_CH_HITS, NBK_REG_CH_DROPS, NBK_REG_CH_TIMEOUTS, NBK_REG_CH_LATE_DONE,
    NBK_REG_BUF_DROPS, NBK_REG_TRIG_ACCEPTED, NBK_REG_TRIG_LATE, NBK_REG_TRIG_BUSY,
    NBK_REG_TRIG_MISSED, NBK_REG_SYNC_COUNT, NBK_REG_STALE, NBK_REG_HOLD_REFUSED,
    NBK_REG_FINE_COUNT_BASE, NBK_REG_FINE_COUNT_BASE + 8'd1, NBK_REG_FINE_COUNT_BASE + 8'd2,
    NBK_REG_FINE_COUNT_BASE + 8'd3: return REG_COUNTER;
    NBK_REG_CHIP_ID, NBK_REG_MODE, NBK_REG_ROUTE, NBK_REG_COMMAND_MASK, NBK_REG_CMD_ENABLE,
    NBK_REG_PORT_MODE, NBK_REG_PORT_TEST_TIME, NBK_REG_WEIGHT, NBK_REG_HOP_LIMIT,
    NBK_REG_LOCK_CFG, NBK_REG_HORIZON, NBK_REG_LATENCY, NBK_REG_PRE, NBK_REG_POST,
    NBK_REG_HOLDOFF, NBK_REG_SAMPLES, NBK_REG_CONV_TIMEOUT, NBK_REG_PERIOD,
    NBK_REG_INJ_TIME, NBK_REG_INJ_CODE, NBK_REG_INJ_MASK_LO, NBK_REG_INJ_MASK_HI,
    NBK_REG_CH_ENABLE_LO, NBK_REG_CH_ENABLE_HI, NBK_REG_TEST_PULSE, NBK_REG_RUN_ROOM,
    NBK_REG_SCRATCH, NBK_REG_CH_SELECT, NBK_REG_SYNC_BASE, NBK_REG_FINE_SELECT: return REG_RW;
    default: return REG_NONE;
  endcase
endfunction

function automatic logic [31:0] reg_mask(logic [7:0] addr);
  if (addr >= NBK_REG_TRIM_BASE && addr < NBK_REG_TRIM_BASE + 8) return 32'hFFFF_FFFF;
  case (addr)
    NBK_REG_CHIP_ID: return 32'h7F;
    NBK_REG_MODE: return 32'h17F;
    NBK_REG_ROUTE: return 32'h10F;
    NBK_REG_COMMAND_MASK, NBK_REG_CMD_ENABLE: return 32'hF;
    NBK_REG_PORT_MODE: return 32'hFF;
    NBK_REG_PORT_TEST_TIME: return 32'hFF_FFFF;
    NBK_REG_HOP_LIMIT: return 32'h1F;
    NBK_REG_HORIZON, NBK_REG_POST: return 32'hFFFF;
    NBK_REG_LATENCY: return 32'h3FFF;
    NBK_REG_PRE: return 32'h1FFF;
    NBK_REG_HOLDOFF, NBK_REG_CONV_TIMEOUT, NBK_REG_TEST_PULSE: return 32'hFF;
    NBK_REG_INJ_CODE: return 32'h3FF;
    NBK_REG_FINE_SELECT: return 32'h13F;
    NBK_REG_SAMPLES: return 32'h3;
    NBK_REG_RUN_ROOM: return 32'h7FF;
    NBK_REG_CH_SELECT: return 32'h3F;
    NBK_REG_WEIGHT, NBK_REG_LOCK_CFG, NBK_REG_PERIOD, NBK_REG_INJ_TIME, NBK_REG_INJ_MASK_LO,
    NBK_REG_INJ_MASK_HI, NBK_REG_CH_ENABLE_LO, NBK_REG_CH_ENABLE_HI,
    NBK_REG_SCRATCH, NBK_REG_SYNC_BASE: return 32'hFFFF_FFFF;
    default: return 32'h0;
  endcase
endfunction

function automatic logic [31:0] reg_reset(logic [7:0] addr);
  case (addr)
    NBK_REG_ID_CODE: return NBK_ID_CODE_VALUE;
    NBK_REG_CHIP_ID: return 32'(NBK_CHIP_ID_DEFAULT);
    NBK_REG_MODE: return NBK_RST_MODE;
    NBK_REG_CMD_ENABLE: return NBK_RST_CMD_ENABLE;
    NBK_REG_PORT_TEST_TIME: return NBK_RST_PORT_TEST_TIME;
    NBK_REG_WEIGHT: return NBK_RST_WEIGHT;
    NBK_REG_HOP_LIMIT: return NBK_RST_HOP_LIMIT;
    NBK_REG_LOCK_CFG: return NBK_RST_LOCK_CFG;
    NBK_REG_HORIZON: return NBK_RST_HORIZON;
    NBK_REG_LATENCY: return NBK_RST_LATENCY;
    NBK_REG_PRE: return NBK_RST_PRE;
    NBK_REG_POST: return NBK_RST_POST;
    NBK_REG_HOLDOFF: return NBK_RST_HOLDOFF;
    NBK_REG_CONV_TIMEOUT: return NBK_RST_CONV_TIMEOUT;
    NBK_REG_PERIOD: return NBK_RST_PERIOD;
    NBK_REG_CH_ENABLE_LO, NBK_REG_CH_ENABLE_HI: return NBK_RST_CH_ENABLE;
    NBK_REG_RUN_ROOM: return NBK_RST_RUN_ROOM;
    default: return 32'h0;
  endcase
endfunction

function automatic bit older24(logic [23:0] a, logic [23:0] b);
  logic [23:0] d = b - a;
  return d != 0 && !d[23];
endfunction

class nbk_tile_model;
  int num_chips;
  int depth [MAX_CHIPS];
  logic [6:0] chip_id [MAX_CHIPS];
  logic [31:0] regs [MAX_CHIPS][256];

  // Time base per chip: syncs taken since its last reset
  sync_sent_t syncs [$];
  longint chip_reset_when [MAX_CHIPS];
  longint release_when [MAX_CHIPS];  // first cycle out of a chip reset, when a test sets it
  int first_sync [MAX_CHIPS];        // index into syncs of the first sync taken, -1 if none
  int sync_guard;
  int stamp_skew = 0;   // bench self-check only: shifts every expected stamp

  // SYNC_BASE of chip k at sync s, kept at index s * MAX_CHIPS + k
  logic [31:0] sync_bases [int];
  // Cycles from a SYNC's commit to chip k's load, where a test has measured them
  int load_offset [int];
  // High byte of the last time marker the controller saw from chip k
  logic [7:0] marker_high [int];

  // Stimulus of the current window
  disc_edge_t discs [MAX_CHIPS][$];
  trig_sent_t trigs [$];
  int window_first_sync;
  longint window_start;
  longint loss_from [MAX_CHIPS];
  longint loss_to [MAX_CHIPS];

  // State kept across windows
  longint busy_until [MAX_CHIPS][NBK_NUM_CHANNELS];
  int last_trig [MAX_CHIPS];
  int trig_seen [MAX_CHIPS];
  int trig_accepted [MAX_CHIPS];
  int trig_late [MAX_CHIPS];
  int trig_busy [MAX_CHIPS];
  int trig_missed [MAX_CHIPS];
  int flagged_summaries [MAX_CHIPS];   // in the current window

  // Trigger sources and registers whose write time matters: every write of
  // MODE is kept with the cycles between which it was executed
  mode_change_t mode_changes [MAX_CHIPS][$];
  mode_change_t period_changes [MAX_CHIPS][$];
  // Load edge of sync s on chip k at index s * MAX_CHIPS + k, where a periodic hit fixed it
  longint load_edges [int];
  // Channels started by a cross trigger from an edge that its own channel ignored
  int cross_from_ignored = 0;
  // Channels with the self source off started by the cross trigger of their
  // own edge, which came while they were busy
  int own_cross_after_busy = 0;
  int fifo_slack = 100;   // cycles a releasable channel FIFO head may wait in the merge
  int root_delay = -1;    // effective delay of the controller's link, when a test needs exact ages

  // Per-channel counters since reset or clear, and error events of the window
  int ch_hits [MAX_CHIPS][NBK_NUM_CHANNELS];
  int ch_drops [MAX_CHIPS][NBK_NUM_CHANNELS];
  int ch_timeouts [MAX_CHIPS][NBK_NUM_CHANNELS];
  int ch_late_done [MAX_CHIPS][NBK_NUM_CHANNELS];
  // Code-density counters, lowest and highest count where a hit's fine time may go either way
  int fine_counts [MAX_CHIPS][4];
  int fine_counts_max [MAX_CHIPS][4];
  // Alternative packet of a hit whose edge coincided with a sampling instant
  logic [65:0] alternate_of [logic [65:0]];
  int error_events [MAX_CHIPS][NBK_NUM_ERR_CLASSES];
  bit error_sources [MAX_CHIPS][NBK_NUM_ERR_CLASSES][64];
  // adc_done pulses a test asked of the converter model in this window, when * 64 + channel
  longint late_asked [MAX_CHIPS][$];

  // Observed packets of the current window, by chip index
  record_t seen [MAX_CHIPS][$];
  record_t seen_errors [MAX_CHIPS][$];
  int unknown_source = 0;
  int lost [MAX_CHIPS];     // records allowed to be lost and missing at the last compare

  // Controller's pair decoding, per chip: the last record decoded, whether a
  // loss (rather than the chip's own stream) took it away, and the pairs
  // since the last single hit packet while that count is known
  bit ref_valid [MAX_CHIPS];
  bit ref_lost [MAX_CHIPS];
  logic [23:0] ref_stamp [MAX_CHIPS];
  int ref_q [MAX_CHIPS];
  int ref_channel [MAX_CHIPS];
  int ref_index [MAX_CHIPS];
  bit ref_tagged [MAX_CHIPS];
  int pair_run [MAX_CHIPS];
  bit pair_run_known [MAX_CHIPS];
  bit delta_written [MAX_CHIPS];

  // Tree as the controller knows it, kept up to date by the bench
  int parent_of [MAX_CHIPS];
  int parent_port_of [MAX_CHIPS];

  // Pair statistics and loss markers of the current window
  int pairs_seen [MAX_CHIPS][3];
  int singles_seen [MAX_CHIPS];
  int longest_pair_run [MAX_CHIPS];
  int discarded [MAX_CHIPS];
  record_t seen_loss [MAX_CHIPS][$];
  int reference_clears = 0;

  // Hit buffer: overflow is predicted only where a test switches it on, with
  // buffer_slack cycles of other packets allowed ahead of a record's departure
  bit buffer_checked = 0;
  int buffer_slack = 5000;

  // Output held by the far end's XOFF, from the cycle the controller set it
  // to the cycle it sent XON, with the records the matcher sent meanwhile
  // before it stopped reading. The specification does not give that count,
  // so a test that holds the output sets it.
  longint hold_from [MAX_CHIPS];
  longint hold_to [MAX_CHIPS];
  int hold_reads [MAX_CHIPS];

  // Epochs whose sync marker the full buffer dropped in this window. The
  // controller sees no marker there, so the records of such an epoch follow
  // those of the epoch before it.
  bit sync_dropped [MAX_CHIPS][4];

  int buf_drops [MAX_CHIPS];
  int stale_records [MAX_CHIPS];

  function new(int chips);
    num_chips = chips;
    sync_guard = 3000;
    for (int k = 0; k < chips; k++) begin
      depth[k] = 0;
      hold_from[k] = -1;
      hold_to[k] = -1;
      hold_reads[k] = 0;
      parent_of[k] = -1;
      parent_port_of[k] = 0;
      reset_chip(k, 0);
    end
    window_first_sync = 0;
    window_start = 0;
  endfunction

  function void reset_chip(int k, longint when);
    chip_id[k] = NBK_CHIP_ID_DEFAULT;
    for (int a = 0; a < 256; a++) regs[k][a] = reg_reset(8'(a));
    chip_reset_when[k] = when;
    release_when[k] = -1;
    first_sync[k] = -1;
    marker_high.delete(k);
    for (int c = 0; c < NBK_NUM_CHANNELS; c++) busy_until[k][c] = 0;
    last_trig[k] = -1;
    mode_changes[k].delete();
    period_changes[k].delete();
    clear_channel_counters(k);
    trig_seen[k] = 0;
    trig_accepted[k] = 0;
    trig_late[k] = 0;
    trig_busy[k] = 0;
    trig_missed[k] = 0;
    delta_written[k] = 0;
    clear_reference(k, 0);
    pair_run[k] = 0;
    pair_run_known[k] = 1;
  endfunction

  function void clear_channel_counters(int k);
    for (int c = 0; c < NBK_NUM_CHANNELS; c++) begin
      ch_hits[k][c] = 0;
      ch_drops[k][c] = 0;
      ch_timeouts[k][c] = 0;
      ch_late_done[k][c] = 0;
    end
    for (int q = 0; q < 4; q++) begin
      fine_counts[k][q] = 0;
      fine_counts_max[k][q] = 0;
    end
    buf_drops[k] = 0;
    stale_records[k] = 0;
  endfunction

  function void count_error(int k, int class_id, int source, int n = 1);
    error_events[k][class_id] += n;
    error_sources[k][class_id][source] = 1;
  endfunction

  function int index_of_id(logic [6:0] id);
    for (int k = 0; k < num_chips; k++) if (chip_id[k] == id) return k;
    return -1;
  endfunction

  // -------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------

  function void note_write(int k, logic [7:0] addr, logic [31:0] data);
    if (reg_access(addr) == REG_RW) regs[k][addr] = data & reg_mask(addr);
    if (addr == NBK_REG_CHIP_ID) chip_id[k] = data[6:0];
    if (addr == NBK_REG_ACTION && data[4]) clear_channel_counters(k);
    if (addr == NBK_REG_MODE) begin
      mode_changes[k].push_back('{from: now_edge(), to: now_edge(), value: regs[k][addr]});
      if (data[NBK_MODE_DELTA]) delta_written[k] = 1;
    end
    if (addr == NBK_REG_PERIOD)
      period_changes[k].push_back('{from: now_edge(), to: now_edge(), value: regs[k][addr]});
  endfunction

  // PERIOD write executed somewhere between the command's sending and its reply
  function void note_period(int k, logic [31:0] data, longint from, longint to);
    regs[k][NBK_REG_PERIOD] = data;
    period_changes[k].push_back('{from: from, to: to, value: data});
  endfunction

  // MODE write executed somewhere between the command's sending and its reply
  function void note_mode(int k, logic [31:0] data, longint from, longint to);
    regs[k][NBK_REG_MODE] = data & reg_mask(NBK_REG_MODE);
    mode_changes[k].push_back('{from: from, to: to, value: regs[k][NBK_REG_MODE]});
    if (data[NBK_MODE_DELTA]) delta_written[k] = 1;
  endfunction

  // MODE in cycle `when`; ambiguous while a write of other sources may be executing
  function logic [31:0] mode_at(int k, longint when, logic [5:0] sources, output bit ambiguous);
    logic [31:0] value = NBK_RST_MODE;
    ambiguous = 0;
    if (mode_changes[k].size() == 0) return regs[k][NBK_REG_MODE];
    foreach (mode_changes[k][i]) begin
      if (when > mode_changes[k][i].to) value = mode_changes[k][i].value;
      else if (when >= mode_changes[k][i].from &&
               ((value ^ mode_changes[k][i].value) & 32'(sources)) != 0)
        ambiguous = 1;
    end
    return value;
  endfunction

  // Cycle whose tile time is `t`, in the time base of the sync in force at `anchor`
  function longint cycle_of_time(int k, logic [31:0] t, longint anchor, output bit known);
    int epoch;
    logic [31:0] base = tile_time(k, anchor, known, epoch);
    return anchor + longint'($signed(t - base));
  endfunction

  function void note_disc(int k, int channel, longint when, int offset_ps = -1);
    discs[k].push_back('{channel: channel, when: when, offset_ps: offset_ps});
  endfunction

  function void note_late_done(int k, int channel, longint when);
    late_asked[k].push_back(when * 64 + longint'(channel));
  endfunction

  // -------------------------------------------------------------------
  // Fine time
  // -------------------------------------------------------------------

  // Rising edge of phase p of chip k after clock edge n, in ps, as the DLL model places it
  function longint phase_delay(int k, int p);
    longint delay = (longint'(p) * CLK_PERIOD_PS + 2) / 4 + longint'(phase_offset_ps[k][p-1]);
    delay = delay % CLK_PERIOD_PS;
    return (delay < 0) ? delay + CLK_PERIOD_PS : delay;
  endfunction

  // Fine times an edge `offset_ps` after its clock edge may decode to, one bit
  // each. A sample is high when the edge comes before its instant and may go
  // either way when both fall in the same time step. A phase that is not
  // running holds a sample we do not know.
  function logic [3:0] fine_choices(int k, int offset_ps);
    int level [4];
    int open [$];
    logic [3:0] choices = '0;
    if (offset_ps < 0) return 4'hF;
    for (int p = 1; p <= 3; p++) begin
      automatic longint delay = phase_delay(k, p);
      if (phase_mode[k][p-1] != PHASE_RUNNING) level[p-1] = 2;
      else if (longint'(offset_ps) < delay) level[p-1] = 1;
      else if (longint'(offset_ps) == delay) level[p-1] = 2;
      else level[p-1] = 0;
      if (level[p-1] == 2) open.push_back(p - 1);
    end
    level[3] = 1;
    for (int pick = 0; pick < (1 << open.size()); pick++) begin
      automatic int sample [4] = level;
      foreach (open[i]) sample[open[i]] = (pick >> i) & 1;
      for (int i = 0; i < 4; i++)
        if (sample[i] == 1) begin
          choices[i] = 1'b1;
          break;
        end
    end
    return choices;
  endfunction

  // Fine times the smallest of several edges' fine times may take
  function logic [3:0] smallest_choices(logic [3:0] each [$]);
    logic [3:0] choices = '0;
    for (int v = 0; v < 4; v++) begin
      automatic bit reached = 0;
      automatic bit floor_ok = 1;
      foreach (each[i]) begin
        if (each[i][v]) reached = 1;
        if ((each[i] >> v) == 0) floor_ok = 0;
      end
      choices[v] = reached && floor_ok;
    end
    return choices;
  endfunction

  function int lowest_choice(logic [3:0] choices);
    for (int v = 0; v < 4; v++) if (choices[v]) return v;
    return 0;
  endfunction

  // MODE.fine put into force by the load of sync s on chip k: the value the
  // register held three cycles before the load edge
  function bit fine_of_sync(int k, int s, output bit known);
    longint lo;
    longint hi;
    bit value = 0;
    known = 1;
    if (s < 0 || (first_sync[k] >= 0 && s < first_sync[k])) return 0;
    if (s >= syncs.size()) begin
      known = 0;
      return 0;
    end
    load_range(k, s, lo, hi);
    foreach (mode_changes[k][i]) begin
      if (mode_changes[k][i].to < lo - 3) value = mode_changes[k][i].value[NBK_MODE_FINE];
      else if (mode_changes[k][i].from <= hi - 3 &&
               mode_changes[k][i].value[NBK_MODE_FINE] != value)
        known = 0;
    end
    return value;
  endfunction

  // MODE.fine_active in cycle `when`
  function bit fine_at(int k, longint when, output bit known);
    bit known_sync;
    int s;
    bit value;
    known = 1;
    if (first_sync[k] < 0 || when < syncs[first_sync[k]].commit) return 0;
    s = sync_at(k, when, known_sync);
    value = fine_of_sync(k, s, known);
    known = known && known_sync;
    return value;
  endfunction

  function void note_sync(longint commit, logic [15:0] correction, logic [6:0] seq);
    syncs.push_back('{commit: commit, correction: correction, seq: seq});
    note_sync_bases(syncs.size() - 1);
    for (int k = 0; k < num_chips; k++)
      if (first_sync[k] < 0 && regs[k][NBK_REG_ROUTE][3:0] != 0) first_sync[k] = syncs.size() - 1;
  endfunction

  function void note_trig(logic [6:0] id, longint moment, longint commit, logic [15:0] age);
    trigs.push_back('{id: id, moment: moment, commit: commit, age: age});
  endfunction

  // Records of one chip after a given edge may be lost (reset or cut link)
  function void allow_loss(int k, longint from, longint to);
    loss_from[k] = from;
    loss_to[k] = to;
  endfunction

  function void start_window();
    for (int k = 0; k < num_chips; k++) begin
      discs[k].delete();
      late_asked[k].delete();
      seen[k].delete();
      seen_errors[k].delete();
      seen_loss[k].delete();
      conversions[k].delete();
      foreach (pairs_seen[k][f]) pairs_seen[k][f] = 0;
      singles_seen[k] = 0;
      longest_pair_run[k] = 0;
      discarded[k] = 0;
      loss_from[k] = -1;
      loss_to[k] = -1;
      flagged_summaries[k] = 0;
      hold_from[k] = -1;
      hold_to[k] = -1;
      hold_reads[k] = 0;
      foreach (error_events[k][c]) begin
        error_events[k][c] = 0;
        foreach (error_sources[k][c][s]) error_sources[k][c][s] = 0;
      end
    end
    trigs.delete();
    cross_from_ignored = 0;
    own_cross_after_busy = 0;
    window_first_sync = syncs.size();
    window_start = now_edge();
  endfunction

  // -------------------------------------------------------------------
  // Time rules
  // -------------------------------------------------------------------

  // Index of the sync whose time base holds at edge `when` on chip k
  function int sync_at(int k, longint when, output bit known);
    int s = -1;
    known = 1;
    if (first_sync[k] < 0) begin
      known = 0;
      return -1;
    end
    for (int i = first_sync[k]; i < syncs.size(); i++) begin
      if (load_edges.exists(i * MAX_CHIPS + k)) begin
        if (when >= load_edges[i * MAX_CHIPS + k]) s = i;
        continue;
      end
      if (when >= syncs[i].commit && when < syncs[i].commit + sync_guard) known = 0;
      if (when >= syncs[i].commit) s = i;
    end
    if (s < 0) known = 0;
    return s;
  endfunction

  // Chip k's first cycle out of reset, where its tile time is 0 until the first sync
  function void note_release(int k, longint when);
    release_when[k] = when;
  endfunction

  // Tile time of cycle `when`: the controller's count since the SYNC commit edge
  function logic [31:0] tile_time(int k, longint when, output bit known, output int epoch);
    int s = sync_at(k, when, known);
    epoch = (s < 0) ? 0 : (s - first_sync[k] + 1) % 4;
    if (s < 0 && release_when[k] >= 0 && when >= release_when[k] &&
        (first_sync[k] < 0 || when < syncs[first_sync[k]].commit)) begin
      known = 1;
      return 32'(when - release_when[k]) + 32'(stamp_skew);
    end
    if (s < 0) return '0;
    return sync_base(k, s) + 32'(syncs[s].correction) + 32'(when - syncs[s].commit) +
           32'(stamp_skew);
  endfunction

  function void note_sync_bases(int s);
    for (int k = 0; k < num_chips; k++) sync_bases[s * MAX_CHIPS + k] = regs[k][NBK_REG_SYNC_BASE];
  endfunction

  function logic [31:0] sync_base(int k, int s);
    if (s < 0 || !sync_bases.exists(s * MAX_CHIPS + k)) return '0;
    return sync_bases[s * MAX_CHIPS + k];
  endfunction

  // Cycle of tile time 0 after reset. Without a release that a test has
  // noted we take the reset itself, a few cycles early.
  function longint reset_zero(int k);
    return (release_when[k] >= 0) ? release_when[k] : chip_reset_when[k];
  endfunction

  // Tile time of cycle `when` in the time base of sync s; s = -1 is the count from reset
  function logic [31:0] time_in_base(int k, int s, longint when);
    if (s < 0) return 32'(when - reset_zero(k));
    return sync_base(k, s) + 32'(syncs[s].correction) + 32'(when - syncs[s].commit) +
           32'(stamp_skew);
  endfunction

  function int epoch_of_base(int k, int s);
    return (s < 0) ? 0 : (s - first_sync[k] + 1) % 4;
  endfunction

  function record_t time_marker(int k, logic [7:0] high, int epoch, longint when);
    record_t r;
    logic [40:0] payload = '0;
    payload[NBK_TMK_HIGH_HI-8:NBK_TMK_HIGH_LO-8] = high;
    payload[NBK_TMK_EPOCH_HI-8:NBK_TMK_EPOCH_LO-8] = 2'(epoch);
    r.kind = NBK_KIND_CTRL;
    r.bits = control_packet(k, NBK_SUB_TIME_MARKER, payload);
    r.epoch = epoch;
    r.when = when;
    r.may_be_lost = 0;
    r.trig = -1;
    return r;
  endfunction

  // Markers of every 2^24 multiple that time base s reaches from cycle `from` to `to`
  function void block_markers(int k, int s, longint from, longint to, longint when,
                              ref record_t markers [$]);
    logic [31:0] t;
    longint c;
    if (from > to) return;

    // The marker of tile time 0 is optional in compare, so the count from
    // reset starts at the first block after it
    if (s < 0) begin
      for (c = reset_zero(k) + 64'h100_0000; c <= to; c += 64'h100_0000)
        if (c >= from)
          markers.push_back(time_marker(k, 8'((c - reset_zero(k)) >> 24), 0, (when >= 0) ? when : c));
      return;
    end
    t = time_in_base(k, s, from);
    c = from + longint'((32'h100_0000 - {8'h0, t[23:0]}) % 32'h100_0000);
    for (; c <= to; c += 64'h100_0000) begin
      t = time_in_base(k, s, c);
      markers.push_back(time_marker(k, t[31:24], epoch_of_base(k, s), (when >= 0) ? when : c));
    end
  endfunction

  // Markers from the load edge `e` of sync s to `to`, after base `old` up to it:
  // the old base's markers before e, the load's own marker and the new base's after it
  function void load_markers(int k, int old, int s, longint from, longint e, longint to,
                             ref record_t markers [$]);
    logic [31:0] old_time = time_in_base(k, old, e);
    logic [31:0] new_time = time_in_base(k, s, e);
    block_markers(k, old, from, e - 1, syncs[s].commit - 1, markers);
    if (new_time[23:0] == 0 || new_time[31:24] != old_time[31:24])
      markers.push_back(time_marker(k, new_time[31:24], epoch_of_base(k, s), syncs[s].commit + 1));
    block_markers(k, s, e + 1, to, -1, markers);
  endfunction

  // Time markers of chip k in this window. A chip loads a sync no earlier than
  // 204 cycles after the SYNC's commit, plus 201 for every hop, and by the sync
  // guard. Markers there are predicted only when every load edge in that range
  // gives the same ones, or from the load edge a test has measured.
  function void predict_time_markers(int k, ref record_t expected [$]);
    longint last = now_edge();
    longint from = window_start;
    bit known;
    int old = sync_at(k, window_start, known);
    if (first_sync[k] >= 0 && old < 0 && window_start >= syncs[first_sync[k]].commit)
      old = first_sync[k];
    for (int s = (old < 0) ? first_sync[k] : old + 1; s >= 0 && s < syncs.size(); s++) begin
      automatic longint lo = syncs[s].commit + 204 + 201 * depth[k];
      automatic longint hi = syncs[s].commit + sync_guard;
      automatic record_t first [$];
      automatic bit same = 1;
      if (load_offset.exists(k)) begin
        lo = syncs[s].commit + load_offset[k];
        hi = lo;
      end
      block_markers(k, old, from, lo - 1, -1, expected);
      load_markers(k, old, s, lo, lo, hi, first);
      for (longint e = lo + 1; e <= hi && same; e++) begin
        automatic record_t other [$];
        load_markers(k, old, s, lo, e, hi, other);
        same = other.size() == first.size();
        foreach (other[i]) if (same && other[i].bits != first[i].bits) same = 0;
      end
      if (!same)
        fail($sformatf("model: chip %0d time markers at the load of sync %0d depend on its load edge",
                       k, s));
      foreach (first[i]) expected.push_back(first[i]);
      old = s;
      from = hi + 1;
    end
    block_markers(k, old, from, last, -1, expected);
  endfunction

  function logic [63:0] header(int k, logic [63:0] p);
    p[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] = 5'(depth[k]);
    p[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] = chip_id[k];
    return p;
  endfunction

  // -------------------------------------------------------------------
  // Prediction
  // -------------------------------------------------------------------

  typedef struct {
    int channel;
    longint when;          // cycle of the stamp
    logic [31:0] stamp;
    int epoch;
    int samples;
    logic [7:0] codes [4];
    longint written;       // edge at which the entry is written, earliest and latest
    longint written_max;
    bit run;               // channel drop run, stamped with its first hit
    longint last_when;
    int count;
    bit buffer_run;        // drop run of the hit buffer
    int marker;            // index of a time or sync marker in the hit buffer, else -1
    longint place;         // merge order in the hit buffer
    bit fine;              // stamped with fine time
    logic [3:0] choices;   // fine times it may carry, one bit each
  } hit_t;

  typedef struct {
    longint test;          // cycle in which the channel tests idle
    int order;             // cross 0, self 1, periodic 2
    longint when;          // cycle of the stamp
    int channel;
    int origin;            // channel of the edge, -1 for a periodic firing
    logic [3:0] choices;   // fine times of the edge, or of the fan-out
  } start_t;

  typedef struct {
    logic [6:0] id;
    bit accepted;
    bit late;
    bit busy;
    bit missed;
    longint moment;
    longint arrival_max;
    int hits;
    int drops;
  } trig_state_t;

  function hit_t new_hit(int k, int channel, longint when);
    hit_t h;
    bit known;
    h.channel = channel;
    h.when = when;
    h.stamp = tile_time(k, when, known, h.epoch);
    if (!known)
      fail($sformatf("model: chip %0d channel %0d stamp at cycle %0d has no known tile time", k,
                     channel, when));
    h.samples = 0;
    foreach (h.codes[i]) h.codes[i] = '0;
    h.written = 0;
    h.written_max = 0;
    h.run = 0;
    h.last_when = when;
    h.count = 0;
    h.buffer_run = 0;
    h.marker = -1;
    h.place = 0;
    h.fine = fine_at(k, when, known);
    if (!known)
      fail($sformatf("model: chip %0d channel %0d stamp at cycle %0d while MODE.fine may be loading",
                     k, channel, when));
    h.choices = 4'b0001;
    return h;
  endfunction

  // -------------------------------------------------------------------
  // Periodic forced triggers
  // -------------------------------------------------------------------

  function longint period_value(logic [31:0] value);
    return (value == 0) ? 64'h1_0000_0000 : longint'(value);
  endfunction

  function bit power_of_two(longint period);
    return (period & (period - 1)) == 0;
  endfunction

  // PERIOD in cycle `when`; ambiguous while a write of another value may be executing
  function longint period_at(int k, longint when, output bit ambiguous);
    logic [31:0] value = NBK_RST_PERIOD;
    ambiguous = 0;
    foreach (period_changes[k][i]) begin
      if (when > period_changes[k][i].to) value = period_changes[k][i].value;
      else if (when >= period_changes[k][i].from && period_changes[k][i].value != value)
        ambiguous = 1;
    end
    return period_value(value);
  endfunction

  function bit period_written_within(int k, longint from, longint to);
    foreach (period_changes[k][i])
      if (period_changes[k][i].to >= from && period_changes[k][i].from <= to) return 1;
    return 0;
  endfunction

  // Periodic source on, or possibly on, in some cycle from `from` to `to`
  function bit periodic_on_within(int k, longint from, longint to);
    bit ambiguous;
    logic [31:0] mode = mode_at(k, from, 6'h10, ambiguous);
    if (mode[4] || ambiguous) return 1;
    foreach (mode_changes[k][i])
      if (mode_changes[k][i].to >= from && mode_changes[k][i].from <= to &&
          mode_changes[k][i].value[4])
        return 1;
    return 0;
  endfunction

  // Edges between which chip k may load sync s
  function void load_range(int k, int s, output longint lo, output longint hi);
    if (load_edges.exists(s * MAX_CHIPS + k)) begin
      lo = load_edges[s * MAX_CHIPS + k];
      hi = lo;
    end else if (load_offset.exists(k)) begin
      lo = syncs[s].commit + load_offset[k];
      hi = lo;
    end else begin
      lo = syncs[s].commit + 204 + 201 * depth[k];
      hi = syncs[s].commit + sync_guard;
    end
  endfunction

  function logic [31:0] base_time(int k, int s, longint when);
    if (s < 0) return 32'(when - release_when[k]) + 32'(stamp_skew);
    return time_in_base(k, s, when);
  endfunction

  // The load edge of sync s from a hit that only the periodic source can have
  // started, in the part of its time base that no load range covers. Firings
  // follow the edge by multiples of a PERIOD wider than the range, so one
  // firing fixes the edge, and it must lie in the range.
  function bit infer_load_edge(int k, int s, longint lo, longint hi, longint stop);
    bit ambiguous;
    longint period = period_at(k, lo, ambiguous);
    logic [31:0] t0 = time_in_base(k, s, hi + 1);
    if (ambiguous || power_of_two(period) || period <= hi - lo) return 0;
    foreach (seen[k][i]) begin
      automatic record_t r = seen[k][i];
      automatic logic [23:0] d;
      automatic longint c;
      automatic logic [31:0] mode;
      automatic longint e;
      if (r.kind == NBK_KIND_CTRL || r.bits[NBK_HIT_SAMPLE_HI:NBK_HIT_SAMPLE_LO] != 0) continue;
      d = r.bits[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO] - t0[23:0];
      c = hi + 1 + longint'($signed(d));
      if (c <= hi || c >= stop || period_written_within(k, lo, c)) continue;
      mode = mode_at(k, c, 6'h3C, ambiguous);
      if (ambiguous || mode[5:2] != 4'b0100) continue;
      e = lo + (c - lo) % period;
      if (e > hi) begin
        fail($sformatf("chip %0d periodic hit at cycle %0d fits no load edge of sync %0d (%0d to %0d)",
                       k, c, s, lo, hi));
        return 0;
      end
      load_edges[s * MAX_CHIPS + k] = e;
      $display("[%0t] model: chip %0d loaded sync %0d at cycle %0d, %0d after its commit, from a periodic hit",
               $time, k, s, e, e - syncs[s].commit);
      return 1;
    end
    return 0;
  endfunction

  // First cycle from `from` on whose tile time is a multiple of a power-of-two PERIOD
  function longint aligned_firing(int k, int s, longint period, longint from);
    logic [31:0] t = base_time(k, s, from);
    return from + (period - longint'(t) % period) % period;
  endfunction

  // Firings of one time base, from its start to the cycle before `stop`. A
  // power-of-two PERIOD fires on tile times t mod PERIOD = 0, any other
  // PERIOD cycles after the last firing or the start. A write of a power of
  // two is in force from the cycle after it is executed; any other value
  // waits for the next firing under the value in force, or the next start.
  function void base_firings(int k, int s, longint start, longint stop, longint first,
                             longint last, ref longint firings [$]);
    bit ambiguous;
    longint period = period_at(k, start, ambiguous);
    longint at = start;
    longint base_end = (stop <= last) ? stop - 1 : last;
    bit reset_base = s < 0;
    if (ambiguous) begin
      fail($sformatf("model: chip %0d PERIOD written while time base %0d starts at cycle %0d",
                     k, s, start));
      return;
    end
    while (1) begin
      longint next;
      logic [31:0] mode;
      if (power_of_two(period))
        next = aligned_firing(k, s, period, (at == start && !reset_base) ? at : at + 1);
      else
        next = at + period;

      // Power-of-two writes before that firing
      foreach (period_changes[k][i]) begin
        automatic mode_change_t w = period_changes[k][i];
        automatic longint value = period_value(w.value);
        automatic longint from;
        automatic longint aligned;
        if (w.to < at || w.from >= next || !power_of_two(value) || value == period) continue;
        from = ((w.from > at) ? w.from : at) + 1;
        aligned = aligned_firing(k, s, value, from);
        // A firing that may fall inside the write changes nothing after it
        // while the source is off, because the new value fires by tile time
        if (next <= w.to || aligned <= w.to) begin
          if (periodic_on_within(k, from, w.to)) begin
            fail($sformatf("model: chip %0d PERIOD %0d written in cycles %0d to %0d, across a possible firing",
                           k, value, w.from, w.to));
            return;
          end
          aligned = aligned_firing(k, s, value, w.to + 1);
        end
        period = value;
        next = aligned;
      end

      if (next >= stop || next > last) break;
      if (next >= first) begin
        mode = mode_at(k, next, 6'h10, ambiguous);
        if (ambiguous)
          fail($sformatf("model: chip %0d periodic firing at cycle %0d during a MODE write", k, next));
        else if (mode[4]) firings.push_back(next);
      end
      period = period_at(k, next, ambiguous);
      if (ambiguous && periodic_on_within(k, next, base_end)) begin
        fail($sformatf("model: chip %0d PERIOD written at the periodic firing of cycle %0d", k, next));
        return;
      end
      at = next;
    end
  endfunction

  // Periodic firings of chip k from `first` to `last`, time base by time base.
  // A base starts at the first cycle after reset or at a sync load. Where a
  // load edge is not known, the periodic source must be off around it, and a
  // PERIOD other than a power of two needs the edge, which a periodic hit
  // after it gives.
  function void periodic_firings(int k, longint first, longint last, ref longint firings [$]);
    int s_last = -1;
    if (!periodic_on_within(k, first, last)) return;
    if (first_sync[k] >= 0)
      for (int i = first_sync[k]; i < syncs.size(); i++)
        if (syncs[i].commit <= last) s_last = i;
    for (int s = (first_sync[k] < 0) ? 0 : first_sync[k]; s <= s_last; s++) begin
      automatic longint lo;
      automatic longint hi;
      automatic longint next_lo = last + 1;
      automatic longint next_hi;
      load_range(k, s, lo, hi);
      if (s < s_last) load_range(k, s + 1, next_lo, next_hi);
      if (lo != hi && hi < last && periodic_on_within(k, hi + 1, next_lo - 1))
        void'(infer_load_edge(k, s, lo, hi, next_lo));
    end
    for (int s = -1; s <= s_last; s++) begin
      automatic longint lo;
      automatic longint hi;
      automatic longint next_lo;
      automatic longint next_hi;
      automatic longint stop;
      if (s >= 0 && s < first_sync[k]) continue;
      if (s < 0) begin
        lo = release_when[k];
        hi = lo;
      end else begin
        load_range(k, s, lo, hi);
      end
      if (s < s_last) begin
        load_range(k, (s < 0) ? first_sync[k] : s + 1, next_lo, next_hi);
        stop = next_lo;
      end else begin
        next_lo = last + 1;
        next_hi = last + 1;
        stop = last + 1;
      end
      if (next_hi <= first || (s >= 0 && lo > last)) continue;
      if (!periodic_on_within(k, (s < 0 || syncs[s].commit < first) ? first : syncs[s].commit,
                              (next_hi < last) ? next_hi : last))
        continue;
      if (s < 0 && lo < 0) begin
        fail($sformatf("model: chip %0d periodic trigger on before its first sync, with no known reset release",
                       k));
        return;
      end
      if (s >= 0) load_range(k, s, lo, hi);
      if (lo != hi) begin
        automatic bit ambiguous;
        automatic longint period = period_at(k, lo, ambiguous);
        if (!power_of_two(period) || ambiguous || period_written_within(k, lo, hi) ||
            periodic_on_within(k, syncs[s].commit, hi)) begin
          fail($sformatf("model: chip %0d periodic trigger on where its load edge of sync %0d is not known",
                         k, s));
          return;
        end
        // A power-of-two PERIOD fires by tile time alone once the load is past
        lo = hi + 1;
      end
      if (next_lo != next_hi && periodic_on_within(k, next_lo, next_hi)) begin
        fail($sformatf("model: chip %0d periodic trigger on where its load edge of sync %0d is not known",
                       k, (s < 0) ? first_sync[k] : s + 1));
        return;
      end
      base_firings(k, s, lo, stop, first, last, firings);
    end
  endfunction

  // Channel sequences of chip k in this window from every trigger source,
  // checked against the converter log, then the channel FIFOs with drop runs
  function void predict_hits(int k, ref hit_t hits [$]);
    start_t starts [$];
    hit_t entries [NBK_NUM_CHANNELS][$];
    longint seq_from [NBK_NUM_CHANNELS][$];
    longint seq_to [NBK_NUM_CHANNELS][$];
    conversion_t conv [NBK_NUM_CHANNELS][$];
    longint firings [$];
    logic [3:0] window_choices [longint][$];
    logic [31:0] fine_select = regs[k][NBK_REG_FINE_SELECT];
    int samples = int'(regs[k][NBK_REG_SAMPLES][1:0]) + 1;
    int holdoff = int'(regs[k][NBK_REG_HOLDOFF][7:0]);
    int timeout = int'(regs[k][NBK_REG_CONV_TIMEOUT][7:0]);
    int horizon = int'(regs[k][NBK_REG_HORIZON][15:0]);
    logic [63:0] enable = {regs[k][NBK_REG_CH_ENABLE_HI], regs[k][NBK_REG_CH_ENABLE_LO]};
    logic [63:0] inject_mask = {regs[k][NBK_REG_INJ_MASK_HI], regs[k][NBK_REG_INJ_MASK_LO]};
    longint last = now_edge();

    foreach (conversions[k][i]) conv[conversions[k][i].channel].push_back(conversions[k][i]);

    // Asked pulses, each one event. One that meets a conversion of its channel
    // would be taken as that conversion's answer, which the model does not follow.
    foreach (late_asked[k][i]) begin
      automatic int c = int'(late_asked[k][i] % 64);
      automatic longint when = late_asked[k][i] / 64;
      automatic bit clash = 0;
      foreach (late_done_requests[k][j])
        if (longint'(late_done_requests[k][j]) == late_asked[k][i])
          fail($sformatf("chip %0d channel %0d: adc_done asked for cycle %0d was not driven", k, c,
                         when));
      foreach (conv[c][j])
        if (when >= conv[c][j].start_when && when <= conv[c][j].done_when) clash = 1;
      if (clash) begin
        fail($sformatf("model: chip %0d channel %0d adc_done asked for cycle %0d during a conversion",
                       k, c, when));
        continue;
      end
      ch_late_done[k][c]++;
      count_error(k, NBK_ERR_LATE_DONE, c);
    end
    for (int c = 0; c < NBK_NUM_CHANNELS; c++) begin
      seq_from[c].push_back(-1);
      seq_to[c].push_back(busy_until[k][c]);
    end

    // Fine times of the enabled channels' edges, window by window: the
    // fan-out carries the smallest of them
    foreach (discs[k][i])
      if (enable[discs[k][i].channel])
        window_choices[discs[k][i].when].push_back(fine_choices(k, discs[k][i].offset_ps));

    // Self and cross from the discriminator edges
    foreach (discs[k][i]) begin
      automatic int c = discs[k][i].channel;
      automatic longint n = discs[k][i].when;
      automatic bit ambiguous;
      automatic logic [31:0] mode = mode_at(k, n + 2, 6'h0C, ambiguous);
      automatic logic [3:0] own = fine_choices(k, discs[k][i].offset_ps);
      automatic logic [3:0] fanned;
      if (ambiguous)
        fail($sformatf("model: chip %0d channel %0d edge at cycle %0d during a MODE write", k, c, n));
      if (!enable[c]) continue;
      fanned = smallest_choices(window_choices[n]);
      if (mode[2])
        starts.push_back('{test: n + 2, order: 1, when: n, channel: c, origin: c, choices: own});
      // With its self source on, a channel takes its own edge only as a self
      // start. An edge it ignored as busy must not start it a cycle later
      // through the fan-out, which starts only the other channels.
      if (mode[3])
        for (int c2 = 0; c2 < NBK_NUM_CHANNELS; c2++)
          if (enable[c2] && !(c2 == c && mode[2]))
            starts.push_back('{test: n + 3, order: 0, when: n, channel: c2, origin: c,
                               choices: fanned});
    end

    // Periodic forced triggers
    periodic_firings(k, window_start, last, firings);
    foreach (firings[i])
      for (int c = 0; c < NBK_NUM_CHANNELS; c++)
        if (enable[c])
          starts.push_back('{test: firings[i], order: 2, when: firings[i], channel: c, origin: -1,
                             choices: 4'b0001});

    starts.sort(x) with (x.test * 4 + longint'(x.order));

    foreach (starts[i]) begin
      automatic start_t st = starts[i];
      automatic int c = st.channel;
      automatic hit_t h;
      automatic longint next_start = st.test + 1;
      automatic longint finish = -1;
      if (st.test < busy_until[k][c]) continue;
      if (st.order == 0 && st.origin == c && busy_until[k][c] == st.test) own_cross_after_busy++;
      if (st.order == 0 && st.origin != c)
        foreach (seq_from[st.origin][j])
          if (seq_from[st.origin][j] < st.test - 1 && seq_to[st.origin][j] > st.test - 1) begin
            cross_from_ignored++;
            break;
          end
      h = new_hit(k, c, st.when);
      if (h.fine) h.choices = st.choices;
      // Code-density counters: own edges through the self source, once per hit
      if (h.fine && st.order == 1 &&
          (fine_select[NBK_FINE_SELECT_ALL] || int'(fine_select[5:0]) == c)) begin
        if ($countones(h.choices) == 1) fine_counts[k][lowest_choice(h.choices)]++;
        for (int q = 0; q < 4; q++) if (h.choices[q]) fine_counts_max[k][q]++;
      end
      for (int s = 0; s < samples; s++) begin
        automatic conversion_t cv;
        automatic longint deadline = next_start + timeout;
        if (st.when + horizon - 3 < deadline) deadline = st.when + horizon - 3;
        if (deadline < next_start) deadline = next_start;
        if (conv[c].size() == 0) begin
          fail($sformatf("chip %0d channel %0d: hit at cycle %0d sample %0d, no adc_start seen",
                         k, c, st.when, s));
          break;
        end
        cv = conv[c].pop_front();
        check(cv.start_when == next_start,
              $sformatf("chip %0d channel %0d: hit at cycle %0d sample %0d: adc_start in cycle %0d, expected %0d",
                        k, c, st.when, s, cv.start_when, next_start));
        if (cv.done_when <= deadline) begin
          h.codes[s] = cv.code;
          h.samples++;
          finish = cv.done_when;
          next_start = cv.done_when + 1;
        end else begin
          // Aborted; the converter answers later, with no conversion running
          finish = deadline;
          ch_timeouts[k][c]++;
          count_error(k, NBK_ERR_CONV_TIMEOUT, c);
          ch_late_done[k][c]++;
          count_error(k, NBK_ERR_LATE_DONE, c);
          break;
        end
      end
      if (finish < 0) continue;
      busy_until[k][c] = finish + 1 + holdoff;
      seq_from[c].push_back(st.test);
      seq_to[c].push_back(busy_until[k][c]);
      if (h.samples == 0) continue;
      h.written = finish + 1;
      h.written_max = finish + 1;
      entries[c].push_back(h);
    end
    for (int c = 0; c < NBK_NUM_CHANNELS; c++)
      foreach (conv[c][i])
        fail($sformatf("chip %0d channel %0d: unexpected conversion started in cycle %0d", k, c,
                       conv[c][i].start_when));

    // Injection: one entry a channel, after the channel's older sequences
    begin
      automatic bit known;
      automatic bit ambiguous;
      automatic logic [31:0] inject_time = regs[k][NBK_REG_INJ_TIME];
      automatic longint at = cycle_of_time(k, inject_time, last, known);
      automatic int epoch;
      automatic logic [31:0] mode;
      if (known && at >= window_start && at <= last &&
          tile_time(k, at, known, epoch) == inject_time && known) begin
        mode = mode_at(k, at, 6'h20, ambiguous);
        if (ambiguous)
          fail($sformatf("model: chip %0d injection at cycle %0d during a MODE write", k, at));
        if (mode[5])
          for (int c = 0; c < NBK_NUM_CHANNELS; c++) begin
            automatic hit_t h;
            if (!inject_mask[c]) continue;
            h = new_hit(k, c, at);
            h.samples = 1;
            h.codes[0] = regs[k][NBK_REG_INJ_CODE][7:0];
            if (h.fine)
              h.choices = 4'b0001 << regs[k][NBK_REG_INJ_CODE][NBK_INJ_CODE_FINE_HI:NBK_INJ_CODE_FINE_LO];
            h.written = at + 2;
            // With fine time a sequence of the injection's stamp and a larger
            // fine time writes after the injected entry
            foreach (entries[c][j]) begin
              automatic bit older = entries[c][j].when < at ||
                                    (entries[c][j].when == at &&
                                     (!h.fine || lowest_choice(entries[c][j].choices) <=
                                                 lowest_choice(h.choices)));
              if (h.fine && entries[c][j].when == at &&
                  $countones(entries[c][j].choices | h.choices) > 1 &&
                  (entries[c][j].choices & h.choices) != 0)
                fail($sformatf("model: chip %0d channel %0d injection order against a sequence of its stamp not decidable",
                               k, c));
              if (older && entries[c][j].written > h.written) h.written = entries[c][j].written;
            end
            h.written_max = h.written + 4;
            entries[c].push_back(h);
          end
      end
    end

    for (int c = 0; c < NBK_NUM_CHANNELS; c++) fifo_channel(k, c, horizon, entries[c], hits);
  endfunction

  // Four-entry FIFO of one channel: every entry leaves no earlier than it is
  // releasable and at most fifo_slack cycles later; a state that depends on
  // where in that band an entry leaves is reported as undecidable
  function void fifo_channel(int k, int c, int horizon, ref hit_t entries [$], ref hit_t hits [$]);
    longint leave_lo [$];
    longint leave_hi [$];
    bit run_open = 0;
    bit run_saturated = 0;
    hit_t run;
    longint run_lo;
    longint run_hi;
    entries.sort(x) with (x.written);

    foreach (entries[i]) begin
      automatic hit_t e = entries[i];
      automatic int occupied_min = 0;
      automatic int occupied_max = 0;
      if (run_open) begin
        // The run is written once two entries are free
        if (e.written_max < run_lo) begin
          join_run(k, c, run, run_saturated, 1, e.when);
          ch_drops[k][c]++;
          count_error(k, NBK_ERR_CHANNEL_DROP, c);
          continue;
        end
        if (e.written <= run_hi + 2) begin
          fail($sformatf("model: chip %0d channel %0d hit at cycle %0d completes while its drop run may be written",
                         k, c, e.when));
          continue;
        end
        close_run(k, c, run, run_lo, run_hi, horizon, leave_lo, leave_hi, hits);
        run_open = 0;
      end
      foreach (leave_lo[j]) begin
        if (leave_lo[j] > e.written_max) occupied_min++;
        if (leave_hi[j] > e.written) occupied_max++;
      end
      if (occupied_max < NBK_CHANNEL_FIFO_DEPTH) begin
        add_entry(e, horizon, leave_lo, leave_hi);
        ch_hits[k][c]++;
        hits.push_back(e);
      end else if (occupied_min >= NBK_CHANNEL_FIFO_DEPTH) begin
        run = e;
        run.run = 1;
        run.samples = 0;
        run.count = 1;
        run.last_when = e.when;
        run_open = 1;
        run_saturated = 0;
        ch_drops[k][c]++;
        count_error(k, NBK_ERR_CHANNEL_DROP, c);
        // Two free: the second oldest entry present has left
        begin
          automatic int present = 0;
          automatic int need = 0;
          foreach (leave_lo[j]) if (leave_hi[j] > e.written) present++;
          need = present - 2;
          run_lo = 0;
          run_hi = 0;
          foreach (leave_lo[j])
            if (leave_hi[j] > e.written) begin
              need--;
              if (need == 0) begin
                run_lo = leave_lo[j];
                run_hi = leave_hi[j];
              end
            end
        end
      end else begin
        fail($sformatf("model: chip %0d channel %0d FIFO state for the hit at cycle %0d not decidable (%0d to %0d entries)",
                       k, c, e.when, occupied_min, occupied_max));
      end
    end
    if (run_open) close_run(k, c, run, run_lo, run_hi, horizon, leave_lo, leave_hi, hits);
  endfunction

  function void add_entry(hit_t e, int horizon, ref longint leave_lo [$], ref longint leave_hi [$]);
    longint lo = e.when + horizon + 1;
    longint hi;
    if (e.written > lo) lo = e.written;
    if (leave_lo.size() > 0 && leave_lo[$] + 1 > lo) lo = leave_lo[$] + 1;
    hi = lo + fifo_slack;
    if (leave_hi.size() > 0 && leave_hi[$] + 4 > hi) hi = leave_hi[$] + 4;
    leave_lo.push_back(lo);
    leave_hi.push_back(hi);
  endfunction

  // A hit, or a run of `count` hits, joins a drop run. Count and span stop at
  // their largest values, and the first hit that does not fit raises the
  // run's one RUN_SATURATED event. A record that joins a buffer run after a
  // dropped sync marker saturates its span whatever its stamp.
  function void join_run(int k, int source, ref hit_t run, ref bit saturated, input int count,
                         input longint last_when, input bit after_sync = 0);
    int count_max = 2 ** NBK_RUN_COUNT_W - 1;
    longint span_max = 2 ** NBK_RUN_SPAN_W - 1;
    bit wide = after_sync || last_when - run.when > span_max;
    bit over = run.count + count > count_max || wide;
    run.count = (run.count + count > count_max) ? count_max : run.count + count;
    run.last_when = wide ? run.when + span_max : last_when;
    if (over && !saturated) begin
      saturated = 1;
      count_error(k, NBK_ERR_RUN_SATURATED, source);
    end
  endfunction

  function void close_run(int k, int c, hit_t run, longint run_lo, longint run_hi, int horizon,
                          ref longint leave_lo [$], ref longint leave_hi [$], ref hit_t hits [$]);
    run.written = run_lo;
    run.written_max = run_hi;
    add_entry(run, horizon, leave_lo, leave_hi);
    leave_hi[$] = run_hi + fifo_slack;
    hits.push_back(run);
  endfunction

  function logic [63:0] hit_packet(int k, hit_t h, int s, bit is_tagged, bit multi,
                                   logic [6:0] trig, int q = -1);
    logic [63:0] p = '0;
    if (q < 0) q = lowest_choice(h.choices);
    p[NBK_HIT_CHANNEL_HI:NBK_HIT_CHANNEL_LO] = 6'(h.channel);
    p[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO] = h.stamp[23:0];
    p[NBK_HIT_CODE_HI:NBK_HIT_CODE_LO] = h.codes[s];
    p[NBK_HIT_SAMPLE_HI:NBK_HIT_SAMPLE_LO] = 2'(s);
    if (h.fine) begin
      // Only sample 0 of a tagged hit is tagged, and carries q where the index was
      is_tagged = is_tagged && s == 0;
      if (is_tagged) p[NBK_HIT_TAG_FINE_HI:NBK_HIT_TAG_FINE_LO] = 2'(q);
      else p[NBK_HIT_FINE_HI:NBK_HIT_FINE_LO] = 2'(q);
    end
    if (is_tagged) begin
      p[NBK_HIT_MULTI] = multi;
      p[NBK_HIT_TRIG_HI:NBK_HIT_TRIG_LO] = trig[2:0];
    end
    return seal_packet(is_tagged ? NBK_KIND_TAG : NBK_KIND_HIT, header(k, p));
  endfunction

  function logic [63:0] control_packet(int k, logic [2:0] sub, logic [40:0] payload);
    logic [63:0] p = '0;
    p[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] = sub;
    p[48:8] = payload;
    return seal_packet(NBK_KIND_CTRL, header(k, p));
  endfunction

  // Trigger decisions of chip k for the triggers of this window
  function void predict_triggers(int k, ref trig_state_t ts [$]);
    int latency = int'(regs[k][NBK_REG_LATENCY][13:0]);
    int pre = int'(regs[k][NBK_REG_PRE][12:0]);
    int post = int'(regs[k][NBK_REG_POST][15:0]);
    longint slot_free_at [NBK_TRIG_SLOTS];
    longint path_max = 400 * (depth[k] + 1);

    foreach (slot_free_at[i]) slot_free_at[i] = -1;
    foreach (trigs[i]) begin
      automatic trig_sent_t t = trigs[i];
      automatic int distance;
      automatic trig_state_t st;
      automatic longint age_min = t.commit - t.moment + 1;
      automatic longint age_max = t.commit - t.moment + path_max;
      automatic int slot = int'(t.id) % NBK_TRIG_SLOTS;
      automatic longint arrival_min = t.commit + 1;
      automatic longint arrival_max = t.commit + path_max;

      // The root's copy arrives with the controller's age plus the link delay,
      // and every other chip's copy is older
      if (root_delay >= 0 && depth[k] == 0) begin
        age_min = t.commit - t.moment + root_delay;
        age_max = age_min;
      end else if (root_delay >= 0) begin
        age_min = t.commit - t.moment + root_delay + 1;
      end

      if (last_trig[k] < 0) distance = 1;
      else distance = (int'(t.id) - last_trig[k] + 128) % 128;
      if (distance == 0 || distance > 63) continue;
      for (int m = 1; m < distance; m++) begin
        st = '{id: 7'(last_trig[k] + m), accepted: 0, late: 0, busy: 0, missed: 1, moment: 0,
               arrival_max: arrival_max, hits: 0, drops: 0};
        ts.push_back(st);
        trig_missed[k]++;
      end
      last_trig[k] = int'(t.id);
      st = '{id: t.id, accepted: 0, late: 0, busy: 0, missed: 0, moment: t.moment,
             arrival_max: arrival_max, hits: 0, drops: 0};
      if (age_min > latency) st.late = 1;
      else if (age_max > latency)
        fail($sformatf("model: trigger %0d age at chip %0d not decidable (%0d..%0d, L %0d)",
                       t.id, k, age_min, age_max, latency));
      if (!st.late) begin
        if (slot_free_at[slot] >= 0 && arrival_min <= slot_free_at[slot]) st.busy = 1;
        else if (slot_free_at[slot] >= 0 && arrival_max <= slot_free_at[slot] + 2000)
          fail($sformatf("model: trigger %0d slot state at chip %0d not decidable", t.id, k));
        else begin
          st.accepted = 1;
          slot_free_at[slot] = t.moment + post + latency + pre + NBK_G_CYCLES;
        end
      end
      if (st.accepted) trig_accepted[k]++;
      if (st.late) trig_late[k]++;
      if (st.busy) trig_busy[k]++;
      ts.push_back(st);
    end
  endfunction

  // -------------------------------------------------------------------
  // Hit buffer
  // -------------------------------------------------------------------

  // A record taken by the hit buffer, with the cycles between which it can
  // be written, taken by the matcher and moved out of the banks
  typedef struct {
    hit_t hit;
    int entries;
    bit sent;
    longint arrive_lo;
    longint arrive_hi;
    longint decide_lo;
    longint decide_hi;
    longint leave_lo;
    longint leave_hi;
    bit hold_back;         // decided only after the held output was released
    int hold_passed;       // sent records passed on during the hold, up to this one
    int hold_after;        // sent records held back, up to this one
  } buffered_t;

  function bit in_trigger_window(int k, hit_t h, ref trig_state_t ts [$]);
    int pre = int'(regs[k][NBK_REG_PRE][12:0]);
    int post = int'(regs[k][NBK_REG_POST][15:0]);
    foreach (ts[j])
      if (ts[j].accepted && h.when >= ts[j].moment - pre && h.when <= ts[j].moment + post)
        return 1;
    return 0;
  endfunction

  // The matcher takes one record a cycle once it is decidable, and a record
  // that leaves the chip holds up the next by the path's packet time. The
  // output stage holds three records and the matcher two more ahead of their
  // decision, and we take both to refill as soon as a record is in the banks.
  static const int HELD_OUTSIDE = NBK_BUFFER_OUTPUT_STAGE + 2;
  // Merge order within a cycle: drop runs, then hits by fine time and channel
  static const int PLACE_SCALE = 512;
  static const int BUFFER_RUN_SOURCE = 63;
  // XOFF or XON reaches the chip's transmitter within a character, a started
  // group, the link and the receiver
  static const int HOLD_EFFECT_CYCLES = 400;

  function void buffer_add(int k, int readout, hit_t h, longint lo, longint hi,
                           ref trig_state_t ts [$], ref buffered_t held [$]);
    buffered_t b;
    int n = held.size();
    longint decidable = lo;
    longint cost;
    if (readout != NBK_READOUT_STREAM && h.marker < 0)
      decidable = (h.run ? h.last_when : h.when) + longint'(regs[k][NBK_REG_LATENCY][13:0]) +
                  longint'(regs[k][NBK_REG_PRE][12:0]) + NBK_G_CYCLES + 1;
    b.hit = h;
    b.entries = (h.run || h.marker >= 0) ? 1 : h.samples;
    b.sent = readout != NBK_READOUT_TRIGGERED || h.marker >= 0 ||
             (!h.run && in_trigger_window(k, h, ts));
    b.arrive_lo = lo;
    b.arrive_hi = hi;
    b.decide_lo = (decidable > lo) ? decidable : lo;
    b.decide_hi = b.decide_lo + 16 + (hi - lo) + buffer_slack;
    if (n > 0) begin
      cost = held[n - 1].sent ? longint'(400 * (depth[k] + 1) * held[n - 1].entries) : 2;
      if (held[n - 1].decide_lo + 1 > b.decide_lo) b.decide_lo = held[n - 1].decide_lo + 1;
      if (held[n - 1].decide_hi + cost > b.decide_hi) b.decide_hi = held[n - 1].decide_hi + cost;
    end
    b.hold_back = 0;
    b.hold_passed = (n > 0) ? held[n - 1].hold_passed : 0;
    b.hold_after = (n > 0) ? held[n - 1].hold_after : 0;
    if (hold_from[k] >= 0 && b.decide_hi >= hold_from[k]) begin
      automatic bit behind = n > 0 && held[n - 1].hold_back;
      if (!behind && hold_to[k] >= 0 && b.decide_lo > hold_to[k] + HOLD_EFFECT_CYCLES) begin
        // Decided after the hold, with nothing held back ahead of it
      end else if (b.decide_lo < hold_from[k] + HOLD_EFFECT_CYCLES) begin
        fail($sformatf("model: chip %0d record at cycle %0d may be decided before or after its output is held",
                       k, h.when));
      end else if (behind || b.hold_passed + (b.sent ? 1 : 0) > hold_reads[k]) begin
        // After XON one packet starts per packet time. The router may take the
        // next packet while one is on the line, so two records may go early.
        automatic longint per = longint'(400 * (depth[k] + 1));
        automatic longint first = hold_to[k] + longint'(NBK_CLOCKS_PER_PACKET) *
                                  longint'((b.hold_after > 2) ? b.hold_after - 2 : 0);
        automatic longint last = hold_to[k] + HOLD_EFFECT_CYCLES +
                                 per * longint'(hold_reads[k] + b.hold_after + 1);
        if (hold_to[k] < 0)
          fail($sformatf("model: chip %0d output held with no XON noted", k));
        b.hold_back = 1;
        if (first > b.decide_lo) b.decide_lo = first;
        if (b.decide_lo + 16 + (hi - lo) + buffer_slack > b.decide_hi)
          b.decide_hi = b.decide_lo + 16 + (hi - lo) + buffer_slack;
        if (last > b.decide_hi) b.decide_hi = last;
        if (b.sent) b.hold_after++;
      end else if (b.sent) begin
        b.hold_passed++;
      end
    end
    if (n < HELD_OUTSIDE) begin
      b.leave_lo = lo;
      b.leave_hi = hi + 4;
    end else begin
      b.leave_lo = (held[n - HELD_OUTSIDE].decide_lo > lo) ? held[n - HELD_OUTSIDE].decide_lo : lo;
      b.leave_hi = ((held[n - HELD_OUTSIDE].decide_hi > hi) ? held[n - HELD_OUTSIDE].decide_hi : hi) + 4;
    end
    held.push_back(b);
  endfunction

  // Free bank entries for a record that reaches the buffer from `lo` to `hi`
  function void bank_free(ref buffered_t held [$], longint lo, longint hi, output int free_min,
                          output int free_max);
    int occupied_min = 0;
    int occupied_max = 0;
    foreach (held[j]) begin
      if (held[j].leave_lo > hi) occupied_min += held[j].entries;
      if (held[j].leave_hi >= lo) occupied_max += held[j].entries;
    end
    free_min = NBK_BUFFER_DEPTH - occupied_max;
    free_max = NBK_BUFFER_DEPTH - occupied_min;
  endfunction

  // Cycles in which marker m may reach the hit buffer, and its place in the
  // merge order. A sync marker and the markers around its load come after
  // every hit stamped before the SYNC's commit and before every hit of the
  // new time base, and no hit has a known stamp in between.
  function void marker_arrival(int k, record_t m, int horizon, output longint lo,
                               output longint hi, output longint place);
    bit is_sync = m.bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_SYNC_MARKER;
    longint load_lo;
    longint load_hi;
    lo = m.when;
    hi = m.when + horizon + 1 + fifo_slack + 16;
    place = m.when * PLACE_SCALE - 1;
    if (first_sync[k] < 0) return;
    for (int i = first_sync[k]; i < syncs.size(); i++) begin
      automatic longint offset = m.when - syncs[i].commit;
      if (is_sync ? offset != 0 : (offset != -1 && offset != 1)) continue;
      load_range(k, i, load_lo, load_hi);
      lo = load_lo;
      hi = load_hi + horizon + fifo_slack + 16;
      place = syncs[i].commit * PLACE_SCALE + offset + 1;
      return;
    end
  endfunction

  // Places of dropped sync markers, each kept as the index in `held` of the
  // record at the place, newest last. A place is let go once the matcher has
  // read its record, and we take the latest cycle it may do so.
  //
  // The buffer keeps four places. A sync marker dropped at a fifth is counted
  // at the newest place, ahead of records that came before it, and those
  // records are then decided as stale. The model does not predict that case,
  // so it stops there.
  function void keep_sync_place(int k, longint when, int place, longint lo, ref buffered_t held [$],
                                ref int places [$]);
    int live [$];
    foreach (places[i])
      if (places[i] >= held.size() || held[places[i]].decide_hi >= lo) live.push_back(places[i]);
    places = live;
    if (places.size() > 0 && places[$] == place) return;
    if (places.size() >= 4)
      fail($sformatf("model: chip %0d sync marker of cycle %0d dropped at a fifth place while four may be kept, not modelled",
                     k, when));
    places.push_back(place);
  endfunction

  // A discarded run takes its place back to the last record written before it
  function void discard_sync_place(ref buffered_t held [$], ref int places [$]);
    if (places.size() == 0 || places[$] != held.size()) return;
    places[$] = held.size() - 1;
    if (places.size() > 1 && places[$-1] == places[$]) places.pop_back();
  endfunction

  // Records of chip k through the hit buffer in merge order: full-buffer drops
  // folded into buffer runs and markers where the test checks the buffer.
  // Markers the buffer drops are taken out of `markers`.
  function void buffer_stage(int k, int readout, ref trig_state_t ts [$], ref hit_t hits [$],
                             ref record_t markers [$]);
    int horizon = int'(regs[k][NBK_REG_HORIZON][15:0]);
    int run_room = int'(regs[k][NBK_REG_RUN_ROOM][10:0]);
    int limit = NBK_BUFFER_DEPTH - NBK_BUFFER_RESERVED;
    buffered_t held [$];
    hit_t order [$];
    hit_t run;
    bit run_open = 0;
    bit run_saturated = 0;
    longint run_lo = 0;
    longint run_hi = 0;
    bit dropped [int];
    int sync_places [$];
    foreach (sync_dropped[k][e]) sync_dropped[k][e] = 0;

    order = hits;
    foreach (order[i])
      order[i].place = order[i].when * PLACE_SCALE +
                       (order[i].run ? 0 : 1 + 64 * lowest_choice(order[i].choices) + order[i].channel);
    if (buffer_checked)
      foreach (markers[m]) begin
        automatic hit_t h;
        h.channel = -1;
        h.when = markers[m].when;
        h.stamp = '0;
        h.epoch = markers[m].epoch;
        h.samples = 0;
        foreach (h.codes[c]) h.codes[c] = '0;
        h.run = 0;
        h.last_when = markers[m].when;
        h.count = 0;
        h.buffer_run = 0;
        h.marker = m;
        marker_arrival(k, markers[m], horizon, h.written, h.written_max, h.place);
        order.push_back(h);
      end
    order.sort(x) with (x.place);

    foreach (order[i]) begin
      automatic hit_t h = order[i];
      automatic longint lo = h.when + horizon + 1;
      automatic longint hi;
      automatic int occupied_min = 0;
      automatic int occupied_max = 0;
      automatic bit known;
      automatic int s = sync_at(k, h.when, known);

      // Written into the buffer once released by the merge
      if (s >= 0 && s + 1 < syncs.size() && syncs[s + 1].commit + horizon < lo)
        lo = syncs[s + 1].commit + horizon;
      if (h.written > lo) lo = h.written;
      hi = ((h.written_max > lo) ? h.written_max : lo) + fifo_slack + 16;

      // A marker closes a pending run. The run goes in ahead of it while two
      // entries are free, is discarded when one is, and stays pending when
      // none is, because the marker is then dropped.
      if (h.marker >= 0) begin
        automatic int free_min;
        automatic int free_max;
        lo = h.written;
        hi = h.written_max;
        if (run_open && lo > run_hi + 2) begin
          buffer_add(k, readout, run, run_lo, run_hi, ts, held);
          run_open = 0;
        end else if (run_open && hi >= run_lo) begin
          fail($sformatf("model: chip %0d marker of cycle %0d arrives while its buffer run may be written (%0d to %0d)",
                         k, h.when, run_lo, run_hi));
          continue;
        end
        bank_free(held, lo, hi, free_min, free_max);
        if (run_open && free_min >= 2) begin
          run.written = lo;
          run.written_max = hi;
          buffer_add(k, readout, run, lo, hi, ts, held);
          run_open = 0;
          bank_free(held, lo, hi, free_min, free_max);
        end else if (run_open && free_min == 1 && free_max == 1) begin
          run_open = 0;
          count_error(k, NBK_ERR_RUN_SATURATED, 63);
          discard_sync_place(held, sync_places);
        end else if (run_open && free_max > 0) begin
          fail($sformatf("model: chip %0d buffer state at the marker of cycle %0d not decidable (%0d to %0d entries free)",
                         k, h.when, free_min, free_max));
          continue;
        end
        if (free_min >= 1) begin
          buffer_add(k, readout, h, lo, hi, ts, held);
        end else if (free_max <= 0) begin
          dropped[h.marker] = 1;
          if (markers[h.marker].bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_SYNC_MARKER) begin
            sync_dropped[k][markers[h.marker].bits[NBK_SMK_EPOCH_HI:NBK_SMK_EPOCH_LO]] = 1;
            keep_sync_place(k, h.when, run_open ? held.size() : held.size() - 1, lo, held,
                            sync_places);
          end
          buf_drops[k]++;
          count_error(k, NBK_ERR_BUFFER_DROP, 0);
        end else begin
          fail($sformatf("model: chip %0d buffer state at the marker of cycle %0d not decidable (%0d to %0d entries free)",
                         k, h.when, free_min, free_max));
        end
        continue;
      end

      if (run_open) begin
        // A channel run joins with its count and last stamp, and counts as
        // one dropped record, because its hits are in CH_DROPS already. A
        // later time base means a sync marker was dropped behind the run. We
        // compare sync indices, because the two epoch bits repeat after four.
        if (hi < run_lo) begin
          join_run(k, BUFFER_RUN_SOURCE, run, run_saturated, h.run ? h.count : 1,
                   h.run ? h.last_when : h.when, s != sync_at(k, run.when, known));
          buf_drops[k]++;
          count_error(k, NBK_ERR_BUFFER_DROP, 0);
          continue;
        end
        if (lo <= run_hi + 2) begin
          fail($sformatf("model: chip %0d record at cycle %0d arrives while its buffer run may be written (%0d to %0d)",
                         k, h.when, run_lo, run_hi));
          continue;
        end
        buffer_add(k, readout, run, run_lo, run_hi, ts, held);
        run_open = 0;
      end

      foreach (held[j]) begin
        if (held[j].leave_lo > hi) occupied_min += held[j].entries;
        if (held[j].leave_hi >= lo) occupied_max += held[j].entries;
      end
      if (!buffer_checked || occupied_max < limit) begin
        buffer_add(k, readout, h, lo, hi, ts, held);
      end else if (occupied_min >= limit && run_room > NBK_BUFFER_RESERVED) begin
        // The run is written once RUN_ROOM entries are free; entries leave
        // the banks in order, so that is when the last one too many has left
        automatic int present = 0;
        automatic int last = held.size() - 1;
        while (last >= 0 && present + held[last].entries <= NBK_BUFFER_DEPTH - run_room) begin
          present += held[last].entries;
          last--;
        end
        run = h;
        run.run = 1;
        run.buffer_run = 1;
        run.samples = 0;
        if (!h.run) begin
          run.count = 1;
          run.last_when = h.when;
        end
        run_saturated = 0;
        run_lo = held[last].leave_lo + 1;
        run_hi = held[last].leave_hi + 4;
        if (run_lo < lo) run_lo = lo;
        if (run_hi < hi) run_hi = hi;
        run.written = run_lo;
        run.written_max = run_hi;
        run_open = 1;
        buf_drops[k]++;
        count_error(k, NBK_ERR_BUFFER_DROP, 0);
      end else begin
        fail($sformatf("model: chip %0d buffer state for the record at cycle %0d not decidable (%0d to %0d entries used)",
                       k, h.when, occupied_min, occupied_max));
      end
    end
    if (run_open) buffer_add(k, readout, run, run_lo, run_hi, ts, held);

    hits.delete();
    foreach (held[j]) if (held[j].hit.marker < 0) hits.push_back(held[j].hit);
    if (dropped.size() > 0) begin
      automatic record_t kept [$];
      foreach (markers[m]) if (!dropped.exists(m)) kept.push_back(markers[m]);
      markers = kept;
    end
  endfunction

  // Sync markers at their place between epochs, and time markers
  function void predict_markers(int k, ref record_t markers [$]);
    for (int i = window_first_sync; i < syncs.size(); i++) begin
      automatic record_t r;
      automatic logic [40:0] payload = '0;
      automatic bit known_delta;
      automatic int epoch;
      if (first_sync[k] < 0 || i < first_sync[k]) continue;
      epoch = (i - first_sync[k] + 1) % 4;
      known_delta = i > first_sync[k];
      if (known_delta)
        payload[NBK_SMK_DELTA_HI-8:NBK_SMK_DELTA_LO-8] =
          32'(syncs[i].correction) - 32'(syncs[i-1].correction) +
          32'(syncs[i-1].commit - syncs[i].commit) + sync_base(k, i) - sync_base(k, i - 1);
      payload[NBK_SMK_SEQ_HI-8:NBK_SMK_SEQ_LO-8] = syncs[i].seq;
      payload[NBK_SMK_EPOCH_HI-8:NBK_SMK_EPOCH_LO-8] = 2'(epoch);
      r.kind = NBK_KIND_CTRL;
      r.bits = control_packet(k, NBK_SUB_SYNC_MARKER, payload);
      // Delta unknown for the first sync after reset: marked by epoch -1 - epoch
      r.epoch = known_delta ? epoch : -1 - epoch;
      r.when = syncs[i].commit;
      r.may_be_lost = 0;
      r.trig = -1;
      markers.push_back(r);
    end
    predict_time_markers(k, markers);
    markers.sort(x) with (x.when);
  endfunction

  // Expected records of chip k, in the chip's output order
  function void predict(int k, ref record_t expected [$], ref record_t summaries [$]);
    hit_t hits [$];
    trig_state_t ts [$];
    record_t markers [$];
    int readout = int'(regs[k][NBK_REG_MODE][1:0]);
    int pre = int'(regs[k][NBK_REG_PRE][12:0]);
    int post = int'(regs[k][NBK_REG_POST][15:0]);

    predict_hits(k, hits);
    if (readout != NBK_READOUT_STREAM) predict_triggers(k, ts);
    predict_markers(k, markers);
    buffer_stage(k, readout, ts, hits, markers);
    foreach (markers[i]) expected.push_back(markers[i]);

    foreach (hits[i]) begin
      automatic int match = -1;
      automatic int match_count = 0;
      automatic int start_id = -1;
      if (hits[i].run) begin
        // Counted by every accepted trigger whose window overlaps the run
        foreach (ts[j])
          if (ts[j].accepted && hits[i].last_when >= ts[j].moment - pre &&
              hits[i].when <= ts[j].moment + post)
            ts[j].drops += hits[i].count;
        if (readout != NBK_READOUT_TRIGGERED) begin
          automatic record_t r;
          automatic logic [40:0] payload = '0;
          payload[NBK_RUN_FIRST_HI-8:NBK_RUN_FIRST_LO-8] = hits[i].stamp[23:0];
          payload[NBK_RUN_COUNT_HI-8:NBK_RUN_COUNT_LO-8] = 10'(hits[i].count);
          payload[NBK_RUN_BUFFER-8] = hits[i].buffer_run;
          r.kind = NBK_KIND_CTRL;
          r.bits = control_packet(k, NBK_SUB_DROP_RUN, payload);
          r.epoch = hits[i].epoch;
          r.when = hits[i].when;
          r.may_be_lost = loss_from[k] >= 0 && hits[i].when >= loss_from[k] &&
                          hits[i].when <= loss_to[k];
          r.trig = -1;
          expected.push_back(r);
        end
        continue;
      end
      // Lowest matching ID counted mod 128 from the oldest trigger still live for the hit
      foreach (ts[j]) begin
        if (ts[j].accepted && start_id < 0 && hits[i].when <= ts[j].moment + post)
          start_id = int'(ts[j].id);
        if (ts[j].accepted && hits[i].when >= ts[j].moment - pre &&
            hits[i].when <= ts[j].moment + post) begin
          match_count++;
          if (match < 0 || (int'(ts[j].id) - start_id + 128) % 128 <
                           (int'(ts[match].id) - start_id + 128) % 128)
            match = j;
        end
      end
      if (readout == NBK_READOUT_TRIGGERED && match < 0) continue;
      for (int s = 0; s < hits[i].samples; s++) begin
        automatic record_t r;
        r.kind = (match >= 0 && (s == 0 || !hits[i].fine)) ? NBK_KIND_TAG : NBK_KIND_HIT;
        r.bits = hit_packet(k, hits[i], s, match >= 0, match_count > 1,
                            (match >= 0) ? ts[match].id : 7'd0);
        for (int q = lowest_choice(hits[i].choices) + 1; q < 4; q++)
          if (hits[i].choices[q])
            alternate_of[{r.kind, hit_packet(k, hits[i], s, match >= 0, match_count > 1,
                                             (match >= 0) ? ts[match].id : 7'd0, q)}] =
              {r.kind, r.bits};
        r.epoch = hits[i].epoch;
        r.when = hits[i].when;
        r.may_be_lost = loss_from[k] >= 0 && hits[i].when >= loss_from[k] &&
                        hits[i].when <= loss_to[k];
        r.trig = (match >= 0) ? int'(ts[match].id) : -1;
        expected.push_back(r);
      end
      // A summary counts hits, not sample packets
      if (match >= 0) ts[match].hits++;
    end

    expected.sort(x) with (x.when);

    if (readout == NBK_READOUT_STREAM) return;
    foreach (ts[j]) begin
      automatic record_t r;
      automatic logic [40:0] payload = '0;
      payload[NBK_SUM_ID_HI-8:NBK_SUM_ID_LO-8] = ts[j].id;
      payload[NBK_SUM_LATE-8] = ts[j].late;
      payload[NBK_SUM_BUSY-8] = ts[j].busy;
      payload[NBK_SUM_MISSED-8] = ts[j].missed;
      payload[NBK_SUM_HITS_HI-8:NBK_SUM_HITS_LO-8] = (ts[j].hits > 16'hFFFF) ? 16'hFFFF : 16'(ts[j].hits);
      payload[NBK_SUM_DROPS_HI-8:NBK_SUM_DROPS_LO-8] = (ts[j].drops > 15'h7FFF) ? 15'h7FFF : 15'(ts[j].drops);
      if (ts[j].late || ts[j].busy || ts[j].missed) begin
        flagged_summaries[k]++;
        count_error(k, NBK_ERR_TRIGGER, 0);
      end
      r.kind = NBK_KIND_CTRL;
      r.bits = control_packet(k, NBK_SUB_SUMMARY, payload);
      r.epoch = 0;
      r.when = ts[j].moment;
      r.may_be_lost = 0;
      r.trig = -1;
      summaries.push_back(r);
    end
  endfunction

  // -------------------------------------------------------------------
  // Scoreboard
  // -------------------------------------------------------------------

  // -------------------------------------------------------------------
  // Controller's decoding of hit packets
  // -------------------------------------------------------------------

  // The chip's own markers and drop runs leave its count of pairs as it is;
  // after a loss the count is not known until the next single hit packet
  function void clear_reference(int k, bit by_loss);
    ref_valid[k] = 0;
    ref_lost[k] = by_loss;
    if (by_loss) pair_run_known[k] = 0;
  endfunction

  // Chip j's packets reach chip r through r's port p
  function bit is_behind(int j, int r, int p);
    int c = j;
    for (int steps = 0; c >= 0 && c < num_chips && steps < num_chips; steps++) begin
      if (parent_of[c] == r) return parent_port_of[c] == p;
      c = parent_of[c];
    end
    return 0;
  endfunction

  function void clear_behind(int r, int p, string why);
    for (int j = 0; j < num_chips; j++)
      if (is_behind(j, r, p)) clear_reference(j, 1);
    reference_clears++;
    $display("[%0t] controller: references behind chip %0d port %0d cleared (%s)", $time, r, p, why);
  endfunction

  // The release of a chip held after failover: the chip and every chip below it
  function void clear_after_failover(int c);
    for (int j = 0; j < num_chips; j++) begin
      automatic int up = j;
      for (int steps = 0; up >= 0 && up < num_chips && steps <= num_chips; steps++) begin
        if (up == c) begin
          clear_reference(j, 1);
          break;
        end
        up = parent_of[up];
      end
    end
    reference_clears++;
    $display("[%0t] controller: references of chip %0d and below cleared at its release", $time, c);
  endfunction

  // A packet the controller's own receiver dropped
  function void receiver_drop();
    for (int j = 0; j < num_chips; j++) clear_reference(j, 1);
    reference_clears++;
    $display("[%0t] controller: every reference cleared by a packet lost at the controller", $time);
  endfunction

  function bit is_loss_marker(rx_packet_t p);
    return p.kind == NBK_KIND_CTRL && p.bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_ERROR &&
           p.bits[NBK_ERR_IN_STREAM];
  endfunction

  // One entry of a pair as the single hit packet that would carry it
  function record_t pair_entry(rx_packet_t p, int entry, int channel, logic [7:0] code,
                               logic [25:0] t, bit quarter, int sample);
    record_t r;
    logic [63:0] b = '0;
    b[NBK_PKT_HOP_HI:NBK_PKT_CHIP_LO] = p.bits[NBK_PKT_HOP_HI:NBK_PKT_CHIP_LO];
    b[NBK_HIT_CHANNEL_HI:NBK_HIT_CHANNEL_LO] = 6'(channel);
    b[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO] = quarter ? t[25:2] : t[23:0];
    b[NBK_HIT_CODE_HI:NBK_HIT_CODE_LO] = code;
    b[NBK_HIT_SAMPLE_HI:NBK_HIT_SAMPLE_LO] = 2'(sample);
    if (quarter) b[NBK_HIT_FINE_HI:NBK_HIT_FINE_LO] = t[1:0];
    r.kind = NBK_KIND_HIT;
    r.bits = seal_packet(NBK_KIND_HIT, b);
    r.epoch = 0;
    r.when = p.when;
    r.may_be_lost = 0;
    r.trig = -1;
    r.format = int'(p.bits[NBK_HIT_FORMAT_HI:NBK_HIT_FORMAT_LO]);
    r.entry = entry;
    return r;
  endfunction

  // A single hit packet sets the reference; a pair is decoded against it
  function void decode_hit(int k, rx_packet_t p);
    record_t r;
    int format = (p.kind == NBK_KIND_HIT) ? int'(p.bits[NBK_HIT_FORMAT_HI:NBK_HIT_FORMAT_LO]) : 0;
    if (format == 0) begin
      r.kind = p.kind;
      r.bits = p.bits;
      r.epoch = 0;
      r.when = p.when;
      r.may_be_lost = 0;
      r.trig = -1;
      r.format = 0;
      r.entry = 0;
      seen[k].push_back(r);
      singles_seen[k]++;
      ref_valid[k] = 1;
      ref_lost[k] = 0;
      ref_stamp[k] = p.bits[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO];
      ref_channel[k] = int'(p.bits[NBK_HIT_CHANNEL_HI:NBK_HIT_CHANNEL_LO]);
      ref_index[k] = int'(p.bits[NBK_HIT_SAMPLE_HI:NBK_HIT_SAMPLE_LO]);
      ref_tagged[k] = p.kind == NBK_KIND_TAG;
      ref_q[k] = (p.kind == NBK_KIND_TAG) ? int'(p.bits[NBK_HIT_TAG_FINE_HI:NBK_HIT_TAG_FINE_LO]) :
                                            int'(p.bits[NBK_HIT_FINE_HI:NBK_HIT_FINE_LO]);
      pair_run[k] = 0;
      pair_run_known[k] = 1;
      return;
    end
    if (format == 3) begin
      fail($sformatf("chip %0d hit packet of format 3: %s", k, packet_str(p.kind, p.bits)));
      return;
    end

    pairs_seen[k][format]++;
    check(delta_written[k],
          $sformatf("chip %0d pair packet while MODE.delta was never set: %s", k,
                    packet_str(p.kind, p.bits)));
    if (pair_run_known[k]) begin
      pair_run[k]++;
      if (pair_run[k] > longest_pair_run[k]) longest_pair_run[k] = pair_run[k];
      check(pair_run[k] <= NBK_PAIR_LIMIT,
            $sformatf("chip %0d pair packet %0d since its last single hit packet: %s", k,
                      pair_run[k], packet_str(p.kind, p.bits)));
    end
    if (!ref_valid[k]) begin
      if (ref_lost[k]) begin
        discarded[k] += 2;
        $display("[%0t] controller: chip %0d pair discarded, no reference after a loss: %s", $time,
                 k, packet_str(p.kind, p.bits));
      end else begin
        fail($sformatf("chip %0d pair packet with no reference (after its own marker, drop run or reset, or first): %s",
                       k, packet_str(p.kind, p.bits)));
      end
      return;
    end

    begin
      automatic bit quarter = format == NBK_FORMAT_PAIR_QUARTERS;
      automatic int delta_a = int'(p.bits[NBK_PAIR_DELTA_A_HI:NBK_PAIR_DELTA_A_LO]);
      automatic int delta_b = int'(p.bits[NBK_PAIR_DELTA_B_HI:NBK_PAIR_DELTA_B_LO]);
      automatic int channel_a = int'(p.bits[NBK_PAIR_CHANNEL_A_HI:NBK_PAIR_CHANNEL_A_LO]);
      automatic int channel_b = int'(p.bits[NBK_PAIR_CHANNEL_B_HI:NBK_PAIR_CHANNEL_B_LO]);
      automatic logic [25:0] base = quarter ? {ref_stamp[k], 2'(ref_q[k])} : {2'b0, ref_stamp[k]};
      // A tagged fine-time reference holds q where the index would be
      automatic int base_index = (ref_tagged[k] && quarter) ? 0 : ref_index[k];
      automatic logic [25:0] time_a = base + 26'(delta_a);
      automatic logic [25:0] time_b = time_a + 26'(delta_b);
      automatic int index_a = (channel_a == ref_channel[k] && delta_a == 0) ? base_index + 1 : 0;
      automatic int index_b = (channel_b == channel_a && delta_b == 0) ? index_a + 1 : 0;
      if (!quarter) begin
        time_a[25:24] = 2'b0;
        time_b[25:24] = 2'b0;
      end
      check(index_a <= 3 && index_b <= 3,
            $sformatf("chip %0d pair read as sample %0d and %0d, past the fourth: %s", k, index_a,
                      index_b, packet_str(p.kind, p.bits)));
      seen[k].push_back(pair_entry(p, 1, channel_a, p.bits[NBK_PAIR_CODE_A_HI:NBK_PAIR_CODE_A_LO],
                                   time_a, quarter, index_a & 3));
      seen[k].push_back(pair_entry(p, 2, channel_b, p.bits[NBK_PAIR_CODE_B_HI:NBK_PAIR_CODE_B_LO],
                                   time_b, quarter, index_b & 3));
      ref_stamp[k] = quarter ? time_b[25:2] : time_b[23:0];
      ref_q[k] = quarter ? int'(time_b[1:0]) : 0;
      ref_channel[k] = channel_b;
      ref_index[k] = index_b;
      ref_tagged[k] = 0;
    end
  endfunction

  function void observe(rx_packet_t p);
    int k;
    record_t r;
    if (!p.crc_ok) begin
      receiver_drop();
      fail($sformatf("controller received a packet with a bad CRC: %s", packet_str(p.kind, p.bits)));
      return;
    end
    k = index_of_id(p.bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO]);
    if (k < 0 && p.kind == NBK_KIND_CTRL &&
        (p.bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_ERROR ||
         p.bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_TIME_MARKER) &&
        p.bits[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] == NBK_CHIP_ID_DEFAULT) begin
      // A chip just out of reset, before it has its ID back
      $display("[%0t] from a chip on the default ID: %s", $time, packet_str(p.kind, p.bits));
      return;
    end
    if (k < 0) begin
      unknown_source++;
      fail($sformatf("packet from unknown chip ID: %s", packet_str(p.kind, p.bits)));
      return;
    end
    if (p.kind != NBK_KIND_CTRL) begin
      decode_hit(k, p);
      return;
    end
    r.kind = p.kind;
    r.bits = p.bits;
    r.epoch = 0;
    r.when = p.when;
    r.may_be_lost = 0;
    r.trig = -1;
    r.format = 0;
    r.entry = 0;
    if (is_loss_marker(p)) begin
      automatic int port = int'(p.bits[NBK_ERR_SOURCE_HI:NBK_ERR_SOURCE_LO]);
      seen_loss[k].push_back(r);
      check(p.bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] == 5'(depth[k]),
            $sformatf("chip %0d loss marker with hop count %0d, expected %0d: %s", k,
                      p.bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO], depth[k], packet_str(p.kind, p.bits)));
      check(port < 4 && p.bits[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO] != 0,
            $sformatf("chip %0d loss marker with source %0d and count %0d: %s", k, port,
                      p.bits[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO], packet_str(p.kind, p.bits)));
      if (port < 4) clear_behind(k, port, "loss marker");
      return;
    end
    case (p.bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO])
      NBK_SUB_TIME_MARKER, NBK_SUB_SYNC_MARKER, NBK_SUB_DROP_RUN: clear_reference(k, 0);
      default: ;
    endcase
    if (p.bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_ERROR) seen_errors[k].push_back(r);
    else seen[k].push_back(r);
  endfunction

  // Error reports of chip k add up, class by class, to the events the model
  // counted in this window, and name a source that had such an event
  function void check_error_reports(int k, string what);
    int reported [NBK_NUM_ERR_CLASSES];
    foreach (reported[c]) reported[c] = 0;
    foreach (seen_errors[k][i]) begin
      automatic logic [63:0] p = seen_errors[k][i].bits;
      automatic int class_id = int'(p[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO]);
      automatic int source = int'(p[NBK_ERR_SOURCE_HI:NBK_ERR_SOURCE_LO]);
      reported[class_id] += int'(p[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO]);
      check(error_sources[k][class_id][source],
            $sformatf("%s: chip %0d error report of class %0d names source %0d, which had no such event",
                      what, k, class_id, source));
    end
    foreach (reported[c])
      check(reported[c] == error_events[k][c],
            $sformatf("%s: chip %0d error reports of class %0d count %0d events, the model %0d",
                      what, k, c, reported[c], error_events[k][c]));
  endfunction

  // -------------------------------------------------------------------
  // Error report pacing
  // -------------------------------------------------------------------

  static const int REPORT_GAP_CYCLES = 4096;
  static const int REPORT_EVENT_PACKETS = 32;
  static const int REPORT_HELD_PACKETS = 8;

  function bit is_event_packet(logic [1:0] kind, logic [63:0] bits);
    if (kind != NBK_KIND_CTRL) return 1;
    case (bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO])
      NBK_SUB_TIME_MARKER, NBK_SUB_SYNC_MARKER, NBK_SUB_SUMMARY, NBK_SUB_DROP_RUN: return 1;
      default: return 0;
    endcase
  endfunction

  function bit is_error_report(logic [1:0] kind, logic [63:0] bits);
    return kind == NBK_KIND_CTRL && bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_ERROR;
  endfunction

  // Latest cycle at which the hit buffer takes a hit stamped in cycle `when`:
  // its entry is written by the deadline and the merge lets it go within
  // fifo_slack of release
  function longint latest_take(int k, longint when);
    return when + longint'(regs[k][NBK_REG_HORIZON][15:0]) + 1 + fifo_slack + 16;
  endfunction

  // The report rule of the error classes on chip k's own packets, in the order
  // they reached its parent's receiver. A report may leave the packet builder
  // once both hold since the previous report of its class left it:
  //  - 4,096 cycles have passed,
  //  - 32 event packets of the chip have left, or none was waiting.
  // When a report left the builder is not seen on the line, because the router
  // may hold a packet of our own until its turn. We take it that fewer than
  // REPORT_HELD_PACKETS of them are held between the builder and the line, so a
  // report left after the start of our own packet that many places ahead of it.
  // In streaming readout every buffered record is sent, so a hit that leaves
  // after the new report but was in the hit buffer by then was waiting.
  // FAILOVER reports are held by neither. Returns the number of report pairs
  // that left while event packets were waiting.
  function int check_report_rule(int k, string what, sent_packet_t sent [$],
                                 record_t expected [$]);
    int previous [NBK_NUM_ERR_CLASSES];
    int events_since [NBK_NUM_ERR_CLASSES];
    longint taken_by [logic [65:0]];
    int backed_up = 0;

    foreach (expected[i])
      if (expected[i].kind != NBK_KIND_CTRL)
        taken_by[{expected[i].kind, expected[i].bits}] = latest_take(k, expected[i].when);
    foreach (previous[c]) begin
      previous[c] = -1;
      events_since[c] = 0;
    end

    foreach (sent[i]) begin
      automatic int class_id;
      automatic int j;
      automatic longint left_after;
      if (is_event_packet(sent[i].kind, sent[i].bits)) begin
        foreach (events_since[c]) events_since[c]++;
        continue;
      end
      if (!is_error_report(sent[i].kind, sent[i].bits)) continue;
      class_id = int'(sent[i].bits[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO]);
      j = previous[class_id];
      previous[class_id] = i;
      if (class_id == NBK_ERR_FAILOVER || j < REPORT_HELD_PACKETS) begin
        events_since[class_id] = 0;
        continue;
      end
      left_after = sent[j - REPORT_HELD_PACKETS].when;

      check(sent[i].when - left_after >= REPORT_GAP_CYCLES,
            $sformatf("%s: chip %0d reports of class %0d start at %0d and %0d, under %0d cycles after our packet %0d places before the first (%0d)",
                      what, k, class_id, sent[j].when, sent[i].when, REPORT_GAP_CYCLES,
                      REPORT_HELD_PACKETS, left_after));

      begin
        automatic int next_hit = -1;
        automatic logic [65:0] key;
        // A pair packet is not a record, so the next single hit packet is taken
        for (int n = i + 1; n < sent.size() && next_hit < 0; n++)
          if (sent[n].kind == NBK_KIND_TAG ||
              (sent[n].kind == NBK_KIND_HIT &&
               sent[n].bits[NBK_HIT_FORMAT_HI:NBK_HIT_FORMAT_LO] == NBK_FORMAT_SINGLE))
            next_hit = n;
        if (next_hit >= 0) key = {sent[next_hit].kind, sent[next_hit].bits};
        if (next_hit >= 0 && taken_by.exists(key) &&
            taken_by[key] < left_after + REPORT_GAP_CYCLES) begin
          backed_up++;
          check(events_since[class_id] >= REPORT_EVENT_PACKETS,
                $sformatf("%s: chip %0d report of class %0d at %0d follows the one at %0d after %0d event packets, while the hit buffer held %s from cycle %0d at the latest",
                          what, k, class_id, sent[i].when, sent[j].when, events_since[class_id],
                          packet_str(sent[next_hit].kind, sent[next_hit].bits), taken_by[key]));
        end
      end
      events_since[class_id] = 0;
    end
    return backed_up;
  endfunction

  // A record of epoch `expected` may follow the sync marker of epoch `seen`
  // when only dropped sync markers lie between them
  function bit epoch_follows(int k, int seen, int expected);
    int e = seen;
    if (expected == seen) return 1;
    for (int step = 1; step < 4; step++) begin
      e = (e + 1) % 4;
      if (!sync_dropped[k][e]) return 0;
      if (e == expected) return 1;
    end
    return 0;
  endfunction

  function bit same_packet(record_t a, record_t b);
    return a.kind == b.kind && a.bits == b.bits;
  endfunction

  // Sync marker with the jump left open when the model cannot know it
  function bit same_sync_marker(record_t e, record_t s);
    logic [63:0] mask = '1;
    if (e.epoch >= 0) return same_packet(e, s);
    if (s.kind != NBK_KIND_CTRL || s.bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] != NBK_SUB_SYNC_MARKER)
      return 0;
    mask[NBK_SMK_DELTA_HI:NBK_SMK_DELTA_LO] = '0;
    mask[NBK_PKT_CRC_HI:NBK_PKT_CRC_LO] = '0;
    return (e.bits & mask) == (s.bits & mask) &&
           packet_crc(s.kind, s.bits) == s.bits[7:0];
  endfunction

  function logic [31:0] full_stamp(int k, longint when);
    bit known;
    int epoch;
    return tile_time(k, when, known, epoch);
  endfunction

  // The controller's 32-bit stamp: the last time marker's high byte over the 24 stamp bits
  function void check_rebuilt_stamp(int k, string what, logic [23:0] stamp, logic [31:0] expected,
                                    record_t r);
    logic [7:0] high = marker_high.exists(k) ? marker_high[k] : 8'h0;
    check({high, stamp} == expected,
          $sformatf("%s: chip %0d stamp rebuilt as %08h after the last time marker, expected %08h: %s",
                    what, k, {high, stamp}, expected, packet_str(r.kind, r.bits)));
  endfunction

  // A hit packet read in the format of its epoch
  typedef struct {
    int channel;
    logic [23:0] stamp;
    int q;
    int sample;
  } hit_fields_t;

  function hit_fields_t parse_hit(record_t r, bit fine);
    hit_fields_t f;
    f.channel = int'(r.bits[NBK_HIT_CHANNEL_HI:NBK_HIT_CHANNEL_LO]);
    f.stamp = r.bits[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO];
    f.q = 0;
    f.sample = int'(r.bits[NBK_HIT_SAMPLE_HI:NBK_HIT_SAMPLE_LO]);
    if (fine && r.kind == NBK_KIND_TAG) begin
      f.q = int'(r.bits[NBK_HIT_TAG_FINE_HI:NBK_HIT_TAG_FINE_LO]);
      f.sample = 0;
    end else if (fine) begin
      f.q = int'(r.bits[NBK_HIT_FINE_HI:NBK_HIT_FINE_LO]);
    end
    return f;
  endfunction

  function bit is_time_marker(record_t r);
    return r.kind == NBK_KIND_CTRL && r.bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_TIME_MARKER;
  endfunction

  // Compare chip k's observed stream with the model; returns records checked
  function int compare(int k, string what);
    record_t expected [$];
    record_t summaries [$];
    record_t markers [$];
    int pending [logic [65:0]];
    int epoch_of [logic [65:0]];
    int trig_of [logic [65:0]];
    bit lossable [logic [65:0]];
    int last_hit_index [int];
    logic [31:0] stamp_of [logic [65:0]];
    int checked = 0;
    int epoch;
    int marker_index = 0;
    logic [23:0] last_stamp;
    bit have_stamp = 0;
    record_t previous;
    hit_fields_t previous_fields;
    bit have_previous = 0;
    int last_q = 0;
    // Format of the epoch being read, from the sync that opened it
    int sync_index = window_first_sync - 1;
    bit fine_known;
    bit fine = fine_of_sync(k, sync_index, fine_known);

    predict(k, expected, summaries);
    foreach (expected[i]) begin
      automatic logic [65:0] key = {expected[i].kind, expected[i].bits};
      if (expected[i].kind == NBK_KIND_CTRL &&
          expected[i].bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] != NBK_SUB_DROP_RUN) begin
        markers.push_back(expected[i]);
        continue;
      end
      if (!pending.exists(key)) pending[key] = 0;
      pending[key]++;
      epoch_of[key] = expected[i].epoch;
      stamp_of[key] = full_stamp(k, expected[i].when);
      trig_of[key] = expected[i].trig;
      lossable[key] = expected[i].may_be_lost;
    end

    if (first_sync[k] < 0 || window_first_sync <= first_sync[k]) epoch = 0;
    else epoch = (window_first_sync - first_sync[k]) % 4;

    foreach (seen[k][i]) begin
      automatic record_t r = seen[k][i];
      automatic logic [65:0] key = {r.kind, r.bits};
      automatic logic [2:0] sub = r.bits[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO];
      check_count++;
      check(r.bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] == 5'(depth[k]),
            $sformatf("%s: chip %0d packet with hop count %0d, expected %0d: %s", what, k,
                      r.bits[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO], depth[k], packet_str(r.kind, r.bits)));

      if (r.kind == NBK_KIND_CTRL) begin
        // A summary, reply or error report may come between the packets of a hit
        if (sub == NBK_SUB_SYNC_MARKER || sub == NBK_SUB_TIME_MARKER || sub == NBK_SUB_DROP_RUN)
          have_previous = 0;
        if (sub == NBK_SUB_SUMMARY) begin
          automatic bit found = 0;
          automatic int id = int'(r.bits[NBK_SUM_ID_HI:NBK_SUM_ID_LO]);
          foreach (summaries[j]) begin
            if (same_packet(summaries[j], r)) begin
              summaries.delete(j);
              found = 1;
              checked++;
              break;
            end
          end
          check(found, $sformatf("%s: chip %0d unexpected summary: %s", what, k,
                                 packet_str(r.kind, r.bits)));
          if (found && last_hit_index.exists(id))
            check(i > last_hit_index[id],
                  $sformatf("%s: chip %0d summary of trigger %0d before its last hit", what, k, id));
        end else if (sub == NBK_SUB_SYNC_MARKER) begin
          if (marker_index < markers.size() && same_sync_marker(markers[marker_index], r)) begin
            marker_index++;
            checked++;
          end else begin
            fail($sformatf("%s: chip %0d unexpected sync marker: %s", what, k,
                           packet_str(r.kind, r.bits)));
          end
          epoch = int'(r.bits[NBK_SMK_EPOCH_HI:NBK_SMK_EPOCH_LO]);
          have_stamp = 0;
          sync_index++;
          fine = fine_of_sync(k, sync_index, fine_known);
        end else if (sub == NBK_SUB_DROP_RUN) begin
          // A drop run takes its place in the stream by its first stamp
          automatic logic [23:0] first = r.bits[NBK_RUN_FIRST_HI:NBK_RUN_FIRST_LO];
          if (have_stamp)
            check(!older24(first, last_stamp),
                  $sformatf("%s: chip %0d drop run stamp %06h after %06h: %s", what, k, first,
                            last_stamp, packet_str(r.kind, r.bits)));
          last_stamp = first;
          last_q = 0;
          have_stamp = 1;
          if (pending.exists(key) && pending[key] > 0) begin
            pending[key]--;
            checked++;
            check(epoch_follows(k, epoch, epoch_of[key]),
                  $sformatf("%s: chip %0d drop run of epoch %0d seen in epoch %0d: %s", what, k,
                            epoch_of[key], epoch, packet_str(r.kind, r.bits)));
            if (epoch_follows(k, epoch, epoch_of[key])) epoch = epoch_of[key];
            check_rebuilt_stamp(k, what, first, stamp_of[key], r);
          end else begin
            fail($sformatf("%s: chip %0d unexpected drop run: %s", what, k,
                           packet_str(r.kind, r.bits)));
          end
        end else if (sub == NBK_SUB_TIME_MARKER && marker_index < markers.size() &&
                     same_packet(markers[marker_index], r)) begin
          marker_index++;
          checked++;
          marker_high[k] = r.bits[NBK_TMK_HIGH_HI:NBK_TMK_HIGH_LO];
        end else if (sub == NBK_SUB_TIME_MARKER && r.bits[48:39] == '0 &&
                     (first_sync[k] < 0 || window_first_sync <= first_sync[k])) begin
          // The tile time starts at 0 after reset: its marker may leave before the first sync
          $display("[%0t] chip %0d: time marker of tile time 0 after reset", $time, k);
          marker_high[k] = '0;
        end else begin
          fail($sformatf("%s: chip %0d unexpected packet: %s", what, k, packet_str(r.kind, r.bits)));
        end
        continue;
      end

      // Hits: order, consecutive samples, then content
      begin
        automatic hit_fields_t fields = parse_hit(r, fine);
        automatic logic [23:0] stamp = fields.stamp;
        automatic int channel = fields.channel;
        automatic int sample = fields.sample;
        if (!fine_known)
          fail($sformatf("%s: chip %0d format of epoch %0d not known to the model: %s", what, k,
                         epoch, packet_str(r.kind, r.bits)));
        if (r.format != 0)
          check((r.format == NBK_FORMAT_PAIR_QUARTERS) == fine,
                $sformatf("%s: chip %0d pair of format %0d in an epoch %s fine time: %s", what, k,
                          r.format, fine ? "with" : "without", packet_str(r.kind, r.bits)));
        if (fine)
          check(r.kind == NBK_KIND_TAG || r.bits[NBK_HIT_FINE_LO-1:NBK_HIT_TRIG_LO] == '0,
                $sformatf("%s: chip %0d untagged fine-time hit with bits [9:8] set: %s", what, k,
                          packet_str(r.kind, r.bits)));
        if (have_stamp) begin
          check(!older24(stamp, last_stamp),
                $sformatf("%s: chip %0d stamp %06h after %06h: %s", what, k, stamp, last_stamp,
                          packet_str(r.kind, r.bits)));
          if (sample == 0 && stamp == last_stamp)
            check(fields.q >= last_q,
                  $sformatf("%s: chip %0d stamp %06h fine time %0d after fine time %0d: %s", what,
                            k, stamp, fields.q, last_q, packet_str(r.kind, r.bits)));
          if (sample == 0 && stamp == last_stamp && have_previous &&
              fields.q == previous_fields.q && channel / 8 == previous_fields.channel / 8)
            // Two entries of one channel can share (stamp, q): an injection and a sequence
            check(channel >= previous_fields.channel,
                  $sformatf("%s: chip %0d equal stamps of one merge group out of channel order: %s after %s",
                            what, k, packet_str(r.kind, r.bits),
                            packet_str(previous.kind, previous.bits)));
        end
        // A lost earlier sample leaves a gap that only a lossable record may show
        if (sample > 0) begin
          automatic bit follows = have_previous && previous_fields.channel == channel &&
                                  previous_fields.stamp == stamp && previous_fields.q == fields.q &&
                                  previous_fields.sample == sample - 1;
          automatic bit may_gap = lossable.exists(key) && lossable[key];
          if (!follows && may_gap)
            $display("%s: chip %0d sample %0d after a lost sample: %s", what, k, sample,
                     packet_str(r.kind, r.bits));
          else
            check(follows,
                  $sformatf("%s: chip %0d sample %0d does not follow its hit's previous sample: %s after %s",
                            what, k, sample, packet_str(r.kind, r.bits),
                            i > 0 ? packet_str(seen[k][i-1].kind, seen[k][i-1].bits) : "nothing"));
        end
        last_stamp = stamp;
        last_q = fields.q;
        have_stamp = 1;
        previous = r;
        previous_fields = fields;
        have_previous = 1;
        if ((!pending.exists(key) || pending[key] == 0) && alternate_of.exists(key) &&
            pending.exists(alternate_of[key]) && pending[alternate_of[key]] > 0) begin
          $display("[%0t] %s: chip %0d fine time of an edge on a sampling instant taken as %0d: %s",
                   $time, what, k, fields.q, packet_str(r.kind, r.bits));
          key = alternate_of[key];
        end
        if (pending.exists(key) && pending[key] > 0) begin
          pending[key]--;
          checked++;
          check(epoch_follows(k, epoch, epoch_of[key]),
                $sformatf("%s: chip %0d hit of epoch %0d seen in epoch %0d: %s", what, k,
                          epoch_of[key], epoch, packet_str(r.kind, r.bits)));
          if (epoch_follows(k, epoch, epoch_of[key])) epoch = epoch_of[key];
          check_rebuilt_stamp(k, what, stamp, stamp_of[key], r);
          if (r.kind == NBK_KIND_TAG) last_hit_index[trig_of[key]] = i;
        end else begin
          fail($sformatf("%s: chip %0d unexpected or duplicated hit: %s", what, k,
                         packet_str(r.kind, r.bits)));
        end
      end
    end

    lost[k] = 0;
    foreach (pending[key])
      if (pending[key] > 0 && !lossable[key])
        fail($sformatf("%s: chip %0d missing %0d x %s", what, k, pending[key],
                       packet_str(key[65:64], key[63:0])));
      else if (pending[key] > 0)
        lost[k] += pending[key];
    for (int j = marker_index; j < markers.size(); j++)
      fail($sformatf("%s: chip %0d missing marker: %s", what, k,
                     packet_str(markers[j].kind, markers[j].bits)));
    foreach (summaries[j])
      fail($sformatf("%s: chip %0d missing summary: %s", what, k,
                     packet_str(summaries[j].kind, summaries[j].bits)));
    $display("%s: chip %0d matched %0d of %0d records, %0d markers, %0d error reports", what,
             k, checked, seen[k].size(), marker_index, seen_errors[k].size());
    if (delta_written[k] || seen_loss[k].size() > 0)
      $display("%s: chip %0d %0d single hit packets, %0d pairs in ticks, %0d in quarter ticks, longest run %0d, %0d records discarded, %0d loss markers",
               what, k, singles_seen[k], pairs_seen[k][1], pairs_seen[k][2], longest_pair_run[k],
               discarded[k], seen_loss[k].size());
    foreach (seen_errors[k][i])
      $display("%s: chip %0d error report class %0d source %0d count %0d", what, k,
               seen_errors[k][i].bits[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO],
               seen_errors[k][i].bits[NBK_ERR_SOURCE_HI:NBK_ERR_SOURCE_LO],
               seen_errors[k][i].bits[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO]);
    return checked;
  endfunction

endclass
