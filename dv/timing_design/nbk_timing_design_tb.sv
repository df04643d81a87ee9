// Directed test of nbk_timing against a behavioural model of the far chips
`include "nbk_tb.svh"

module nbk_timing_design_tb;

  localparam int PORTS = 4;

  // Design latencies: the tile time loads, and m_trig shows, three cycles
  // after the receiver's report; port_delay changes two cycles after it.
  localparam int LOAD_LATENCY = 3;
  localparam int TRIG_LATENCY = 3;
  localparam int DELAY_LATENCY = 2;

  // The load takes the sync_base and mode_fine inputs of the report cycle
  localparam int BASE_LEAD = 3;

  // Receiver model: a field group is reported this long after its arrival
  // edge, a lone K-character sooner. Any value works for the timing unit.
  localparam int FIELD_LATENCY = 212;
  localparam int CHAR_LATENCY = 52;

  localparam int PROBE_ALL_HOLDOFF = 4096;
  localparam int MARKER_SHIFT = 24;

  localparam bit [2:0] KG_SYNC = 3'd0;
  localparam bit [2:0] KG_TRIG = 3'd1;
  localparam bit [2:0] KG_REPLY = 3'd2;
  localparam bit [2:0] KG_PROBE = 3'd3;
  localparam bit [2:0] KG_PROBE_ALL = 3'd4;

  localparam int KIND_SYNC = 0;
  localparam int KIND_TRIG = 1;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  nbk_tb_watchdog #(.DEFAULT_CYCLES(2000000)) u_watchdog (.clk(clk));

  // DUT
  logic [        31:0] now;
  logic [         1:0] epoch;
  logic [        15:0] res_time;
  logic [        31:0] edge_time;
  logic [         1:0] edge_epoch;
  logic                edge_fine;
  logic                force_fire;
  logic [        31:0] force_time;
  logic [         1:0] force_epoch;
  logic                force_fine;
  logic                inject_fire;
  logic [        31:0] inject_time;
  logic [         1:0] inject_epoch;
  logic                inject_fine;
  logic                fine_active;
  logic                m_tmark_valid;
  logic [        31:0] m_tmark_stamp;
  logic [         1:0] m_tmark_epoch;
  logic                m_smark_valid;
  logic [        31:0] m_smark_delta;
  logic [         6:0] m_smark_seq;
  logic [         1:0] m_smark_epoch;
  logic                sync_load;
  logic [        31:0] sync_delta;
  logic                m_trig_valid;
  logic [         6:0] m_trig_id;
  logic [        31:0] m_trig_time;
  logic [        15:0] m_trig_age;
  logic [PORTS*18-1:0] port_delay;
  logic [   PORTS-1:0] port_stale;
  logic [ PORTS*8-1:0] drift_status;
  logic [        31:0] last_delta;
  logic                sync_count_event;
  logic [   PORTS-1:0] kg_valid = '0;
  logic [ PORTS*3-1:0] kg_type = '0;
  logic [PORTS*16-1:0] kg_value = '0;
  logic [ PORTS*7-1:0] kg_id = '0;
  logic [PORTS*16-1:0] kg_arrival = '0;
  logic [ PORTS*8-1:0] kg_drift = '0;
  logic [ PORTS*8-1:0] port_drift = '0;
  logic [   PORTS-1:0] port_up = '0;
  logic [   PORTS-1:0] port_reset = '0;
  logic [   PORTS-1:0] probe_commit_valid = '0;
  logic [PORTS*16-1:0] probe_commit_time = '0;
  logic [   PORTS-1:0] failover_mask = '0;
  logic [   PORTS-1:0] command_mask = '0;
  logic [   PORTS-1:0] probe_request = '0;
  logic                probe_all_request = 1'b0;
  logic [        31:0] period = 32'd65536;
  logic                src_periodic = 1'b0;
  logic [        31:0] inj_time = '0;
  logic                src_inject = 1'b0;
  logic [        31:0] sync_base = '0;
  logic                mode_fine = 1'b0;
  logic [   PORTS-1:0] m_sync_valid;
  logic [   PORTS-1:0] m_sync_ready = '0;
  logic [PORTS*16-1:0] m_sync_age;
  logic [PORTS*16-1:0] m_sync_arrival;
  logic [ PORTS*7-1:0] m_sync_id;
  logic [   PORTS-1:0] m_trig_req_valid;
  logic [   PORTS-1:0] m_trig_req_ready = '0;
  logic [PORTS*16-1:0] m_trig_req_age;
  logic [PORTS*16-1:0] m_trig_req_arrival;
  logic [ PORTS*7-1:0] m_trig_req_id;
  logic [   PORTS-1:0] m_reply_valid;
  logic [   PORTS-1:0] m_reply_ready = '0;
  logic [PORTS*16-1:0] m_reply_arrival;
  logic [ PORTS*7-1:0] m_reply_drift;
  logic [   PORTS-1:0] m_probe_valid;
  logic [   PORTS-1:0] m_probe_ready = '0;
  logic [   PORTS-1:0] m_probe_all_valid;
  logic [   PORTS-1:0] m_probe_all_ready = '0;

  nbk_timing u_dut (.*);

  // Cycle count: during cycle n, cycle == n. Inputs are driven and outputs
  // checked at the falling edge.
  int cycle = -1;
  int release_cycle = 0;
  bit running = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic bit [15:0] res_at(int n);
    return 16'(n - release_cycle);
  endfunction

  // Far chips and links
  int link_delay[PORTS];  // A to B, and B to A when the receivers were reset
  int link_skew [PORTS];  // extra cycles from B to A
  int far_drift [PORTS];  // far receiver's drift counter
  int own_drift [PORTS];  // our receiver's drift counter
  bit far_alive [PORTS];
  bit far_stale [PORTS];
  bit hold_reply[PORTS];

  // Receiver reports waiting for their cycle
  typedef struct {
    int at;
    int port;
    bit [2:0] kind;
    bit [15:0] value;
    bit [6:0] id;
    bit [15:0] arrival;
    bit [7:0] drift;
  } report_t;

  report_t reports[$];

  task automatic report(int port, bit [2:0] kind, bit [15:0] value, bit [6:0] id, int arrival,
                        int drift, int at);
    report_t r;
    r.at      = at;
    r.port    = port;
    r.kind    = kind;
    r.value   = value;
    r.id      = id;
    r.arrival = res_at(arrival);
    r.drift   = 8'(drift);
    reports.push_back(r);
  endtask

  logic [PORTS-1:0] reported;

  always @(negedge clk) begin
    reported = '0;
    kg_valid <= '0;
    for (int i = reports.size() - 1; i >= 0; i--) begin
      if (reports[i].at == cycle) begin
        if (reported[reports[i].port]) `NBK_ERROR("two reports on one port in one cycle");
        reported[reports[i].port] = 1'b1;
        kg_valid[reports[i].port]          <= 1'b1;
        kg_type[reports[i].port*3+:3]      <= reports[i].kind;
        kg_value[reports[i].port*16+:16]   <= reports[i].value;
        kg_id[reports[i].port*7+:7]        <= reports[i].id;
        kg_arrival[reports[i].port*16+:16] <= reports[i].arrival;
        kg_drift[reports[i].port*8+:8]     <= reports[i].drift;
        reports.delete(i);
      end
    end
  end

  // Expected model state, from the specification's equations
  // A load's value without SYNC_BASE, which the monitor adds at the load
  typedef struct {
    int at;
    bit [31:0] value;
    bit [6:0] seq;
  } load_t;

  typedef struct {
    int at;
    int arrival;
    bit [6:0] id;
    bit [15:0] age;
  } trig_t;

  typedef struct {
    bit [15:0] age;
    bit [15:0] arrival;
    bit [6:0]  id;
  } forward_t;

  typedef struct {
    int at;
    int port;
    bit [15:0] delay;
    bit asym;
  } delay_t;

  typedef struct {
    bit [15:0] arrival;
    bit [6:0]  drift;
  } reply_t;

  load_t           loads            [    $];
  trig_t           trigs            [    $];
  forward_t        forwards         [    2] [PORTS] [$];
  delay_t          delay_updates    [    $];
  reply_t          replies          [PORTS] [    $];

  // Status as the model has it, for the age of a new report
  bit       [15:0] model_delay      [PORTS];
  bit              model_asym       [PORTS];
  bit              model_delay_valid[PORTS];

  // Acceptance filters of the model
  bit              sync_seen = 1'b0;
  bit       [ 6:0] sync_last;
  bit              trig_seen = 1'b0;
  bit       [ 6:0] trig_last;

  int              probes_taken     [PORTS];
  int              probe_alls_taken [PORTS];
  int              trig_count = 0;
  int              sync_count = 0;
  int              inject_count = 0;
  int              force_count = 0;
  int              marker_count = 0;
  bit       [31:0] last_trig_time;

  function automatic bit is_new(bit seen, bit [6:0] last, bit [6:0] id);
    bit [6:0] ahead = id - last;
    return !seen || (ahead != 0 && !ahead[6]);
  endfunction

  function automatic bit [15:0] age_of(int port, bit [15:0] value, int drift);
    int sum = int'(value) + int'($signed(model_delay[port])) + drift;
    if (sum < 0) return 16'h0000;
    if (sum > 16'hFFFF) return 16'hFFFF;
    return 16'(sum);
  endfunction

  // A SYNC from the far chip on a port: committed at edge commit with the
  // given correction, reported at arrival + FIELD_LATENCY (+ extra)
  task automatic send_sync(int port, int commit, bit [15:0] correction, bit [6:0] seq,
                           bit expect_new, int extra = 0);
    int        arrival = commit + link_delay[port] + own_drift[port];
    int        at = arrival + FIELD_LATENCY + extra;
    bit [15:0] age = age_of(port, correction, own_drift[port]);
    report(port, KG_SYNC, correction, seq, arrival, own_drift[port], at);
    if (expect_new) begin
      load_t l;
      l.at    = at + LOAD_LATENCY;
      l.value = 32'(age) + 32'(16'(res_at(l.at) - res_at(arrival)));
      l.seq   = seq;
      loads.push_back(l);
      for (int p = 0; p < PORTS; p++) begin
        if (command_mask[p] && port_up[p])
          forwards[KIND_SYNC][p].push_back('{age, res_at(arrival), seq});
      end
      sync_seen = 1'b1;
      sync_last = seq;
    end
  endtask

  task automatic send_trig(int port, int commit, bit [15:0] age_field, bit [6:0] id, bit expect_new,
                           int extra = 0);
    int        arrival = commit + link_delay[port] + own_drift[port];
    int        at = arrival + FIELD_LATENCY + extra;
    bit [15:0] age = age_of(port, age_field, own_drift[port]);
    report(port, KG_TRIG, age_field, id, arrival, own_drift[port], at);
    if (expect_new) begin
      trig_t t;
      t.at      = at + TRIG_LATENCY;
      t.arrival = arrival;
      t.id      = id;
      t.age     = age;
      trigs.push_back(t);
      for (int p = 0; p < PORTS; p++) begin
        if (command_mask[p] && port_up[p])
          forwards[KIND_TRIG][p].push_back('{age, res_at(arrival), id});
      end
      trig_seen = 1'b1;
      trig_last = id;
    end
  endtask

  task automatic send_probe(int port, int commit);
    int arrival = commit + link_delay[port] + own_drift[port];
    report(port, KG_PROBE, 16'h0, 7'h0, arrival, own_drift[port], arrival + CHAR_LATENCY);
  endtask

  task automatic send_probe_all(int port, int commit);
    int arrival = commit + link_delay[port] + own_drift[port];
    report(port, KG_PROBE_ALL, 16'h0, 7'h0, arrival, own_drift[port], arrival + CHAR_LATENCY);
  endtask

  // Far end of a probe committed by us at edge commit: it answers after its
  // own turnaround, and our delay follows from the spec's arithmetic
  task automatic far_answer(int port, int commit);
    int            far_arrival = commit + link_delay[port] + link_skew[port] + far_drift[port];
    int            turnaround = 40 + $urandom_range(0, 200);
    int            reply_commit = far_arrival + turnaround;
    int            arrival = reply_commit + link_delay[port] + own_drift[port];
    int            at = arrival + FIELD_LATENCY;
    bit     [15:0] sum;
    delay_t        d;
    report(port, KG_REPLY, 16'(turnaround) | (far_stale[port] ? 16'h8000 : 16'h0000),
           7'(far_drift[port]), arrival, own_drift[port], at);
    sum = res_at(arrival) - res_at(commit) - 16'(turnaround) - 16'($signed(7'(far_drift[port]))) -
        16'(own_drift[port]);
    d.at = at + DELAY_LATENCY;
    d.port = port;
    d.delay = 16'($signed(sum) >>> 1);
    d.asym = sum[0];
    delay_updates.push_back(d);
    `NBK_CHECK_EQ(int'($signed(d.delay)), link_delay[port] + link_skew[port] / 2,
                  "link delay of the model");
  endtask

  // Transmitter model: takes each request after a short random wait
  int wait_sync[PORTS], wait_trig[PORTS], wait_reply[PORTS], wait_probe[PORTS], wait_all[PORTS];

  function automatic bit take(bit valid, inout int wait_count);
    if (!valid) begin
      wait_count = -1;
      return 1'b0;
    end
    if (wait_count < 0) wait_count = $urandom_range(0, 30);
    if (wait_count == 0) begin
      wait_count = -1;
      return 1'b1;
    end
    wait_count--;
    return 1'b0;
  endfunction

  task automatic transmitters();
    for (int p = 0; p < PORTS; p++) begin
      bit     ready_sync;
      bit     ready_trig;
      bit     ready_reply;
      bit     ready_probe;
      bit     ready_all;
      reply_t r;

      ready_sync  = take(m_sync_valid[p], wait_sync[p]);
      ready_trig  = take(m_trig_req_valid[p], wait_trig[p]);
      ready_reply = !hold_reply[p] && take(m_reply_valid[p], wait_reply[p]);
      ready_probe = take(m_probe_valid[p], wait_probe[p]);
      ready_all   = take(m_probe_all_valid[p], wait_all[p]);

      m_sync_ready[p]       <= ready_sync;
      m_trig_req_ready[p]   <= ready_trig;
      m_reply_ready[p]      <= ready_reply;
      m_probe_ready[p]      <= ready_probe;
      m_probe_all_ready[p]  <= ready_all;
      probe_commit_valid[p] <= ready_probe;

      if (ready_sync) begin
        check_forward(KIND_SYNC, p, m_sync_age[p*16+:16], m_sync_arrival[p*16+:16],
                      m_sync_id[p*7+:7]);
      end
      if (ready_trig) begin
        check_forward(KIND_TRIG, p, m_trig_req_age[p*16+:16], m_trig_req_arrival[p*16+:16],
                      m_trig_req_id[p*7+:7]);
      end
      if (ready_reply) begin
        if (replies[p].size() == 0) begin
          `NBK_ERROR($sformatf("unexpected reply request on port %0d", p));
        end else begin
          r = replies[p].pop_front();
          `NBK_CHECK_EQ(m_reply_arrival[p*16+:16], r.arrival, "reply arrival");
          `NBK_CHECK_EQ(m_reply_drift[p*7+:7], r.drift, "reply drift");
        end
      end

      // The PROBE is committed at the next edge
      if (ready_probe) begin
        probes_taken[p]++;
        probe_commit_time[p*16+:16] <= res_at(cycle + 1);
        if (far_alive[p]) far_answer(p, cycle + 1);
      end
      if (ready_all) probe_alls_taken[p]++;
    end
  endtask

  always @(negedge clk) begin
    if (running) transmitters();
  end

  function automatic void check_forward(int kind, int port, bit [15:0] age, bit [15:0] arrival,
                                        bit [6:0] id);
    if (forwards[kind][port].size() == 0) begin
      `NBK_ERROR($sformatf(
                 "unexpected %s forward on port %0d", kind == KIND_SYNC ? "SYNC" : "TRIG", port));
    end else begin
      forward_t f = forwards[kind][port].pop_front();
      `NBK_CHECK_EQ(age, f.age, "forwarded age");
      `NBK_CHECK_EQ(arrival, f.arrival, "forwarded arrival");
      `NBK_CHECK_EQ(id, f.id, "forwarded number");
    end
  endfunction

  // Reference model of the counters, checked every cycle
  bit [31:0] model_now;
  bit [31:0] model_history       [2];
  bit [ 1:0] model_epoch;
  bit [ 1:0] epoch_history       [2];
  bit [31:0] model_delta;
  bit [31:0] base_seen           [BASE_LEAD];
  bit        fine_seen           [BASE_LEAD];
  bit        model_fine;
  bit        fine_history        [2];
  int        next_force;
  bit        force_reload = 1'b0;
  bit        checking = 1'b1;

  // Configuration inputs read here still hold the previous cycle's values,
  // which are the ones the design used for this cycle's outputs.
  always @(negedge clk) begin
    if (running) monitor();
  end

  task automatic monitor();
    bit           load_now;
    bit    [31:0] previous;
    bit           marker_expected;
    bit           force_expected;
    bit           power_of_two;
    bit           count_due;
    load_t        load;
    trig_t        trig;
    bit    [31:0] expected;

    load_now         = 1'b0;
    previous         = model_now;

    model_history[1] = model_history[0];
    model_history[0] = model_now;
    epoch_history[1] = epoch_history[0];
    epoch_history[0] = model_epoch;
    fine_history[1]  = fine_history[0];
    fine_history[0]  = model_fine;

    // sync_base as the design sampled it in the previous cycle, newest first
    for (int i = BASE_LEAD - 1; i > 0; i--) begin
      base_seen[i] = base_seen[i-1];
      fine_seen[i] = fine_seen[i-1];
    end
    base_seen[0] = sync_base;
    fine_seen[0] = mode_fine;

    // Tile time
    if (cycle == release_cycle) begin
      model_now   = 0;
      model_epoch = 0;
      model_fine  = 0;
      previous    = 0;
    end else if (loads.size() != 0 && loads[0].at == cycle) begin
      load        = loads.pop_front();
      load_now    = 1'b1;
      model_now   = base_seen[BASE_LEAD-1] + load.value;
      model_fine  = fine_seen[BASE_LEAD-1];
      model_delta = model_now - (previous + 1);
      model_epoch++;
      sync_count++;
      `NBK_CHECK_EQ(m_smark_seq, load.seq, "sync marker sequence number");
      if (checking) begin
        `NBK_CHECK_EQ(sync_delta, model_delta, "sync delta");
        `NBK_CHECK_EQ(m_smark_delta, model_delta, "sync marker delta");
      end
      `NBK_CHECK_EQ(m_smark_epoch, model_epoch, "sync marker epoch");
    end else begin
      model_now = previous + 1;
    end

    // Periodic trigger: low bits for a power of two, else a count restarted
    // at every firing of either kind and at every sync load (reset counts as
    // a firing)
    power_of_two = (period & (period - 1)) == 0;
    count_due    = 1'b0;
    if (force_reload) next_force = cycle - 1 + int'(period);
    force_reload = 1'b0;
    if (cycle == release_cycle) begin
      force_reload = 1'b1;
    end else if (load_now) begin
      next_force = cycle + int'(period);
    end else if (cycle == next_force) begin
      count_due    = 1'b1;
      force_reload = 1'b1;
    end else if (power_of_two && (model_now & (period - 1)) == 0) begin
      force_reload = 1'b1;
    end
    force_expected = src_periodic && (cycle != release_cycle) &&
        (power_of_two ? (model_now & (period - 1)) == 0 : count_due);
    if (force_fire) force_count++;
    if (inject_fire) inject_count++;
    if (m_tmark_valid) marker_count++;

    // Probed delays
    for (int i = delay_updates.size() - 1; i >= 0; i--) begin
      if (delay_updates[i].at == cycle) begin
        model_delay[delay_updates[i].port]       = delay_updates[i].delay;
        model_asym[delay_updates[i].port]        = delay_updates[i].asym;
        model_delay_valid[delay_updates[i].port] = 1'b1;
        delay_updates.delete(i);
      end
    end

    if (!checking) begin
      if (trigs.size() != 0 && trigs[0].at == cycle) void'(trigs.pop_front());
      return;
    end

    `NBK_CHECK_EQ(res_time, res_at(cycle), "residence counter");
    `NBK_CHECK_EQ(now, model_now, "tile time");
    `NBK_CHECK_EQ(epoch, model_epoch, "epoch");
    `NBK_CHECK_EQ(sync_load, load_now, "sync_load");
    `NBK_CHECK_EQ(m_smark_valid, load_now, "sync marker");
    `NBK_CHECK_EQ(sync_count_event, load_now, "sync count event");
    `NBK_CHECK_EQ(last_delta, (sync_count == 0) ? 32'h0 : model_delta, "last delta");
    if (cycle >= release_cycle + 2) begin
      `NBK_CHECK_EQ(edge_time, model_history[1], "edge_time");
      `NBK_CHECK_EQ(edge_epoch, epoch_history[1], "edge_epoch");
      `NBK_CHECK_EQ(edge_fine, fine_history[1], "edge_fine");
    end

    // MODE.fine in force, beside every time copy
    `NBK_CHECK_EQ(fine_active, model_fine, "fine_active");
    `NBK_CHECK_EQ(force_fine, model_fine, "force_fine");
    `NBK_CHECK_EQ(inject_fine, model_fine, "inject_fine");

    // Time markers: every block boundary, and a sync that moves to another block
    marker_expected = (model_now[MARKER_SHIFT-1:0] == 0) ||
        (load_now && model_now[31:MARKER_SHIFT] != previous[31:MARKER_SHIFT]);
    `NBK_CHECK_EQ(m_tmark_valid, marker_expected, "time marker");
    if (marker_expected) begin
      `NBK_CHECK_EQ(m_tmark_stamp, {model_now[31:MARKER_SHIFT], 24'h0}, "time marker stamp");
      `NBK_CHECK_EQ(m_tmark_epoch, model_epoch, "time marker epoch");
    end

    `NBK_CHECK_EQ(force_fire, force_expected, "periodic trigger");
    if (force_expected) begin
      `NBK_CHECK_EQ(force_time, model_now, "periodic trigger time");
      `NBK_CHECK_EQ(force_epoch, model_epoch, "periodic trigger epoch");
    end

    // Injection
    `NBK_CHECK_EQ(inject_fire, src_inject && (model_now == inj_time), "injection");
    if (inject_fire) begin
      `NBK_CHECK_EQ(inject_time, model_now, "injection time");
      `NBK_CHECK_EQ(inject_epoch, model_epoch, "injection epoch");
    end

    // New triggers, in the time base of this cycle
    if (trigs.size() != 0 && trigs[0].at == cycle) begin
      trig     = trigs.pop_front();
      expected = model_now - (32'(trig.age) + 32'(16'(res_at(cycle) - res_at(trig.arrival))));
      `NBK_CHECK_EQ(m_trig_valid, 1'b1, "new trigger");
      `NBK_CHECK_EQ(m_trig_id, trig.id, "trigger ID");
      `NBK_CHECK_EQ(m_trig_age, trig.age, "trigger age");
      `NBK_CHECK_EQ(m_trig_time, expected, "trigger time");
      last_trig_time = m_trig_time;
      trig_count++;
    end else begin
      `NBK_CHECK_EQ(m_trig_valid, 1'b0, "no new trigger");
    end

    for (int p = 0; p < PORTS; p++) begin
      `NBK_CHECK_EQ(port_delay[p*18+:18], {model_delay_valid[p], model_asym[p], model_delay[p]},
                    $sformatf("port %0d delay status", p));
    end
  endtask

  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Waits until nothing is scheduled and no request is up for 8 cycles in a
  // row, longer than any path from a report to a request
  task automatic wait_quiet();
    int quiet = 0;
    while (quiet < 8) begin
      @(negedge clk);
      if (reports.size() != 0 || loads.size() != 0 || trigs.size() != 0 ||
          delay_updates.size() != 0 || (|m_probe_valid) || (|m_sync_valid) ||
          (|m_trig_req_valid) || (|m_reply_valid) || (|m_probe_all_valid)) begin
        quiet = 0;
      end else begin
        quiet++;
      end
    end
  endtask

  // Tile time of the last SYNC's sender at edge n, plus the SYNC_BASE that
  // sync was loaded with, for the alignment checks
  int        sync_commit;
  bit [15:0] sync_correction;
  bit [31:0] sync_far_base = '0;

  function automatic bit [31:0] far_time(int n);
    return sync_far_base + 32'(sync_correction) + 32'(n - sync_commit);
  endfunction

  task automatic pulse_probe(int port);
    probe_request[port] <= 1'b1;
    @(negedge clk);
    probe_request[port] <= 1'b0;
  endtask

  function automatic int effective_delay(int port);
    return int'($signed(port_delay[port*18+:16])) + int'($signed(drift_status[port*8+:8]));
  endfunction

  task automatic set_own_drift(int port, int value);
    own_drift[port] = value;
    port_drift[port*8+:8] <= 8'(value);
  endtask

  task automatic sync_and_check(string what, bit [6:0] seq);
    sync_commit     = cycle + 10;
    sync_correction = 0;
    send_sync(0, sync_commit, sync_correction, seq, 1'b1);
    wait_quiet();
    `NBK_CHECK_EQ(now, far_time(cycle), {what, ": tile time equals the sender's count"});
  endtask

  // Relock and soft link reset of our end: the port is stale until one probe,
  // after which the delay and drift match the line again. Measured delays
  // are link_delay + own_drift inward and link_delay + link_skew + far_drift
  // outward, and the line is the same both ways.
  task automatic test_stale();
    checking      = 1'b0;
    failover_mask <= 4'b0001;
    command_mask  <= 4'b0000;
    port_up       <= 4'b0001;
    link_delay = '{5, 3, 3, 3};
    link_skew  = '{0, 0, 0, 0};
    far_drift  = '{1, 0, 0, 0};
    far_alive  = '{1, 0, 0, 0};
    set_own_drift(0, 1);
    cycles(20);
    `NBK_CHECK_EQ(port_stale[0], 1'b0, "not stale after reset");
    pulse_probe(0);
    wait_quiet();
    `NBK_CHECK_EQ(port_delay[17:0], {1'b1, 1'b0, 16'd5}, "first probe");
    `NBK_CHECK_EQ(effective_delay(0), 6, "effective delay after the first probe");

    // Lock lost, the line grows by two both ways, the far picker follows and
    // ours restarts with its count unchanged
    port_up[0] <= 1'b0;
    cycles(5);
    `NBK_CHECK_EQ(port_stale[0], 1'b1, "stale after the lock loss");
    link_delay[0] = 7;
    link_skew[0]  = -2;
    far_drift[0]  = 3;
    port_up[0] <= 1'b1;
    cycles(20);
    `NBK_CHECK_EQ(port_stale[0], 1'b1, "stale after the relock");
    `NBK_CHECK(effective_delay(0) != 8, "delay wrong before the new probe");

    // A PROBE from the far end is answered with the stale flag
    send_probe(0, cycle);
    replies[0].push_back('{res_at(cycle + link_delay[0] + own_drift[0]) - 16'h8000, 7'(own_drift[0])});
    wait_quiet();

    pulse_probe(0);
    wait_quiet();
    `NBK_CHECK_EQ(port_stale[0], 1'b0, "not stale after the probe");
    `NBK_CHECK_EQ(drift_status[7:0], 8'(far_drift[0]), "drift taken from the far end");
    `NBK_CHECK_EQ(effective_delay(0), link_delay[0] + own_drift[0],
                  "effective delay after relock and one probe");
    `NBK_CHECK_EQ(port_delay[16], 1'b0, "asym after relock and one probe");
    sync_and_check("after relock and one probe", 7'd5);

    // Our picker moves once more afterwards and is followed
    set_own_drift(0, 2);
    cycles(5);
    `NBK_CHECK_EQ(effective_delay(0), link_delay[0] + own_drift[0], "effective delay after a move");
    sync_and_check("after a move", 7'd6);

    // Soft link reset of our end clears our count and the offset
    port_reset[0] <= 1'b1;
    port_up[0]    <= 1'b0;
    set_own_drift(0, 0);
    cycles(64);
    port_reset[0] <= 1'b0;
    `NBK_CHECK_EQ(port_stale[0], 1'b1, "stale after a soft link reset");
    `NBK_CHECK_EQ(drift_status[7:0], 8'd0, "drift cleared by the soft link reset");
    link_delay[0] = 9;
    link_skew[0]  = -4;
    far_drift[0]  = 4;
    port_up[0] <= 1'b1;
    cycles(20);
    pulse_probe(0);
    wait_quiet();
    `NBK_CHECK_EQ(port_stale[0], 1'b0, "not stale after the probe");
    `NBK_CHECK_EQ(effective_delay(0), link_delay[0] + own_drift[0],
                  "effective delay after a soft link reset and one probe");
    sync_and_check("after a soft link reset and one probe", 7'd7);

    // A reply from a stale far end leaves a good delay alone
    far_stale[0] = 1'b1;
    link_skew[0] = 0;
    pulse_probe(0);
    wait_quiet();
    `NBK_CHECK_EQ(effective_delay(0), link_delay[0] + own_drift[0],
                  "effective delay kept on a stale far end's reply");
    far_stale[0] = 1'b0;
  endtask

  // Main directed sequence
  task automatic test_basic();
    int c;
    int base_probes[PORTS];
    int base_alls  [PORTS];

    // Port 1 is the parent, port 0 a second parent with an uneven link,
    // ports 2 and 3 are children and 2 is down
    failover_mask <= 4'b0011;
    command_mask  <= 4'b1100;
    port_up       <= 4'b1011;
    link_delay = '{5, 9, 4, 6};
    link_skew  = '{1, 0, 0, 0};
    far_drift  = '{4, -3, 0, 0};
    own_drift  = '{-1, 2, 0, 0};
    far_alive  = '{1, 1, 0, 0};
    cycles(50);

    // Probe the parent, and ask again while the first is out
    pulse_probe(1);
    while (probes_taken[1] == 0) @(negedge clk);
    cycles(3);
    pulse_probe(1);
    cycles(20);
    `NBK_CHECK_EQ(m_probe_valid[1], 1'b0, "second probe held while the first is out");
    `NBK_CHECK_EQ(probes_taken[1], 1, "probes sent on port 1");
    own_drift[1] = 3;
    wait_quiet();
    `NBK_CHECK_EQ(probes_taken[1], 2, "probes sent on port 1");
    `NBK_CHECK_EQ(port_delay[1*18+:18], {1'b1, 1'b0, 16'd9}, "port 1 delay");

    // The uneven link sets asym
    pulse_probe(0);
    wait_quiet();
    `NBK_CHECK_EQ(port_delay[0*18+:18], {1'b1, 1'b1, 16'd5}, "port 0 delay");

    // A PROBE from the far end, then a newer one before the reply leaves
    hold_reply[1] = 1'b1;
    c             = cycle;
    send_probe(1, c);
    cycles(link_delay[1] + own_drift[1] + CHAR_LATENCY + 10);
    `NBK_CHECK_EQ(m_reply_valid[1], 1'b1, "reply requested");
    send_probe(1, cycle);
    replies[1].push_back('{res_at(cycle + link_delay[1] + own_drift[1]), 7'(own_drift[1])});
    cycles(link_delay[1] + own_drift[1] + CHAR_LATENCY + 10);
    hold_reply[1] = 1'b0;
    wait_quiet();
    `NBK_CHECK_EQ(replies[1].size(), 0, "reply taken");

    // Picker moves between the probe and the sync are followed exactly
    own_drift[1]    = 5;
    far_drift[1]    = -1;
    sync_commit     = cycle + 10;
    sync_correction = 0;
    send_sync(1, sync_commit, sync_correction, 7'd10, 1'b1);
    wait_quiet();
    `NBK_CHECK_EQ(now, far_time(cycle), "tile time equals the sender's count after SYNC");

    // A trigger from the parent: T is the sender's trigger moment
    c = cycle + 7;
    send_trig(1, c, 16'd300, 7'd20, 1'b1);
    wait_quiet();
    `NBK_CHECK_EQ(last_trig_time, far_time(c) - 32'd300, "trigger time equals the sender's moment");

    // Duplicates and a port outside the failover mask
    send_trig(0, cycle, 16'd300, 7'd20, 1'b0);
    send_trig(1, cycle + 300, 16'd300, 7'd19, 1'b0);
    send_trig(1, cycle + 600, 16'd300, 7'd84, 1'b0);
    send_trig(3, cycle + 900, 16'd300, 7'd21, 1'b0);
    send_sync(0, cycle + 1200, 16'd0, 7'd10, 1'b0);
    wait_quiet();
    send_trig(1, cycle, 16'd250, 7'd83, 1'b1);
    wait_quiet();
    `NBK_CHECK_EQ(trig_count, 2, "triggers passed to the matcher");

    // Two copies in one cycle: port 0 wins, with its own delay and drift
    c = cycle;
    send_trig(0, c, 16'd100, 7'd84, 1'b1,
              link_delay[1] + own_drift[1] - link_delay[0] - own_drift[0]);
    send_trig(1, c, 16'd100, 7'd84, 1'b0);
    wait_quiet();

    // SYNC and TRIG reported in one cycle: the trigger is in the new time base
    c               = cycle;
    sync_commit     = c;
    sync_correction = 16'd1000;
    send_sync(0, c, sync_correction, 7'd11, 1'b1,
              link_delay[1] + own_drift[1] - link_delay[0] - own_drift[0]);
    send_trig(1, c, 16'd200, 7'd85, 1'b1);
    wait_quiet();

    // A TRIG reported one cycle before a SYNC lands in the old base and is
    // moved by the matcher
    c = cycle;
    send_trig(1, c, 16'd200, 7'd86, 1'b1);
    send_sync(1, c, 16'd0, 7'd12, 1'b1, 1);
    wait_quiet();

    // Repeated sequence numbers
    send_sync(1, cycle, 16'd0, 7'd12, 1'b0);
    send_sync(0, cycle + 300, 16'd0, 7'd11, 1'b0);
    send_sync(1, cycle + 600, 16'd0, 7'd76, 1'b0);
    wait_quiet();

    // PROBE_ALL: probes every parent, passes on to the children, then holds off
    base_probes = probes_taken;
    base_alls   = probe_alls_taken;
    c           = cycle;
    send_probe_all(1, c);
    send_probe_all(3, c + 100);
    wait_quiet();
    `NBK_CHECK_EQ(probes_taken[0] - base_probes[0], 1, "PROBE_ALL probes port 0");
    `NBK_CHECK_EQ(probes_taken[1] - base_probes[1], 1, "PROBE_ALL probes port 1");
    `NBK_CHECK_EQ(probes_taken[3] - base_probes[3], 0, "PROBE_ALL leaves port 3 alone");
    `NBK_CHECK_EQ(probe_alls_taken[3] - base_alls[3], 1, "PROBE_ALL passed on to port 3");
    `NBK_CHECK_EQ(probe_alls_taken[2] - base_alls[2], 0,
                  "PROBE_ALL not sent to a port that is down");
    `NBK_CHECK_EQ(probe_alls_taken[1] - base_alls[1], 0, "PROBE_ALL not sent back up");
    send_probe_all(0, cycle);
    wait_quiet();
    `NBK_CHECK_EQ(probes_taken[0] - base_probes[0], 1, "PROBE_ALL inside the hold-off ignored");
    probe_all_request <= 1'b1;
    @(negedge clk);
    probe_all_request <= 1'b0;
    wait_quiet();
    `NBK_CHECK_EQ(probe_alls_taken[3] - base_alls[3], 2, "ACTION PROBE_ALL passed on");
    `NBK_CHECK_EQ(probes_taken[1] - base_probes[1], 1, "ACTION PROBE_ALL probes nothing here");
    while (cycle < c + link_delay[1] + own_drift[1] + CHAR_LATENCY + PROBE_ALL_HOLDOFF)
      @(negedge clk);
    send_probe_all(0, cycle);
    wait_quiet();
    `NBK_CHECK_EQ(probes_taken[0] - base_probes[0], 2, "PROBE_ALL after the hold-off accepted");
    `NBK_CHECK_EQ(port_delay[0*18+:18], {1'b1, 1'b1, 16'd5}, "port 0 delay after the drift moved");
    `NBK_CHECK_EQ(port_delay[1*18+:18], {1'b1, 1'b0, 16'd9}, "port 1 delay after the drift moved");

    // Periodic trigger with a power of two
    period       <= 32'd256;
    src_periodic <= 1'b1;
    cycles(3000);
    `NBK_CHECK(force_count >= 11, "periodic triggers seen");

    // And with another period, restarted by a sync
    src_periodic <= 1'b0;
    period       <= 32'd300;
    cycles(5);
    send_sync(1, cycle, 16'd500, 7'd13, 1'b1);
    cycles(50);
    src_periodic <= 1'b1;
    wait_quiet();
    c = force_count;
    cycles(3000);
    `NBK_CHECK(force_count - c >= 9, "periodic triggers seen");
    src_periodic <= 1'b0;

    // Injection
    inj_time     <= now + 32'd400;
    src_inject   <= 1'b1;
    cycles(600);
    src_inject <= 1'b0;
    `NBK_CHECK_EQ(inject_count, 1, "injections");

    // A port going down drops its request
    send_trig(1, cycle, 16'd50, 7'd87, 1'b1);
    cycles(link_delay[1] + own_drift[1] + FIELD_LATENCY + 1);
    port_up[3] <= 1'b0;
    forwards[KIND_TRIG][3].delete();
    wait_quiet();
    port_up[3] <= 1'b1;
    cycles(10);

    `NBK_CHECK_EQ(sync_count, 4, "syncs applied");
    `NBK_CHECK(marker_count >= 1, "time marker at 0");
  endtask

  // The 2^24 block boundary, then a sync back into block 0
  task automatic test_marker();
    failover_mask <= 4'b0001;
    command_mask  <= 4'b0000;
    port_up       <= 4'b0001;
    link_delay = '{3, 3, 3, 3};
    link_skew  = '{0, 0, 0, 0};
    far_drift  = '{0, 0, 0, 0};
    own_drift  = '{0, 0, 0, 0};
    far_alive  = '{1, 0, 0, 0};
    period       <= 32'd1 << 20;
    src_periodic <= 1'b1;
    cycles(20);
    pulse_probe(0);
    wait_quiet();

    // Only the model runs on the way, to keep the test quick
    checking = 1'b0;
    while (now != (32'd1 << MARKER_SHIFT) - 32'd100) @(negedge clk);
    checking = 1'b1;
    while (now != (32'd1 << MARKER_SHIFT) + 32'd100) @(negedge clk);
    `NBK_CHECK_EQ(force_count, 16, "periodic triggers up to 2^24");
    `NBK_CHECK_EQ(marker_count, 2, "markers at 0 and 2^24");
    sync_commit     = cycle;
    sync_correction = 16'd7;
    send_sync(0, cycle, sync_correction, 7'd1, 1'b1);
    wait_quiet();
    `NBK_CHECK_EQ(marker_count, 3, "marker for block 0 after the sync");
    `NBK_CHECK_EQ(now, far_time(cycle), "tile time after the sync");
  endtask

  // SYNC_BASE. Ports 0 and 1 are parents with equal links, port 2 a child
  // that gets the forwarded SYNCs, whose correction must not include the base.
  int base_link_time;  // commit to load, in cycles

  // A SYNC on port 0 whose load should land on target. The base follows from
  // t(e) = SYNC_BASE + age + (e - a), with the age and e - a of our link model.
  task automatic base_sync(string what, bit [31:0] target, bit [6:0] seq, bit marker_expected);
    bit [31:0] base;
    bit [31:0] old_time;
    bit [31:0] jump;
    int        load_at;
    sync_commit     = cycle + 10;
    sync_correction = 16'(40 + seq);
    load_at         = sync_commit + base_link_time;
    base            = target - 32'(sync_correction) - 32'(base_link_time);
    sync_base     <= base;
    sync_far_base = base;
    send_sync(0, sync_commit, sync_correction, seq, 1'b1);
    // The model's time before the load, read once the monitor has run
    while (cycle < load_at - 1) @(negedge clk);
    #1;
    old_time = model_now;
    @(negedge clk);
    #1;
    jump = target - (old_time + 32'd1);
    `NBK_CHECK_EQ(sync_load, 1'b1, {what, ": load in the expected cycle"});
    `NBK_CHECK_EQ(now, target, {what, ": loaded time"});
    `NBK_CHECK_EQ(sync_delta, jump, {what, ": delta"});
    `NBK_CHECK_EQ(m_smark_delta, jump, {what, ": sync marker delta"});
    `NBK_CHECK_EQ(m_tmark_valid, marker_expected, {what, ": time marker at the load"});
    if (marker_expected) begin
      `NBK_CHECK_EQ(m_tmark_stamp, target & 32'hFF00_0000, {what, ": time marker stamp"});
    end
    wait_quiet();
    `NBK_CHECK_EQ(last_delta, jump, {what, ": LAST_DELTA"});
    `NBK_CHECK_EQ(now, far_time(cycle), {what, ": tile time equals base plus the sender's count"});
  endtask

  task automatic test_base();
    bit [31:0] old_time;
    int        report_at;
    int        c;
    failover_mask <= 4'b0011;
    command_mask  <= 4'b0100;
    port_up       <= 4'b0111;
    link_delay = '{3, 3, 3, 3};
    link_skew  = '{0, 0, 0, 0};
    far_drift  = '{0, 0, 0, 0};
    own_drift  = '{0, 0, 0, 0};
    far_alive  = '{1, 1, 0, 0};
    base_link_time = link_delay[0] + own_drift[0] + FIELD_LATENCY + LOAD_LATENCY;
    cycles(20);
    pulse_probe(0);
    wait_quiet();
    pulse_probe(1);
    wait_quiet();

    // A write alone does not move the tile time
    old_time = now;
    sync_base <= 32'hDEAD_BEEF;
    cycles(100);
    `NBK_CHECK_EQ(now, old_time + 32'd100, "tile time after a SYNC_BASE change alone");
    `NBK_CHECK_EQ(sync_count, 0, "no load from a SYNC_BASE change");

    // Into another 2^24 block, then exactly onto the start of that block
    // from inside it, which needs the marker as well
    base_sync("into block 12", 32'h1234_5678, 7'd1, 1'b1);
    base_sync("onto 12000000 from inside the block", 32'h1200_0000, 7'd2, 1'b1);

    // Near the top, then across the 2^32 wrap into block 0. The second base
    // is FFFFxxxx, so base + age + (e - a) itself wraps.
    base_sync("up to FFFFF000", 32'hFFFF_F000, 7'd3, 1'b1);
    base_sync("across the wrap", 32'h0000_0010, 7'd4, 1'b1);
    `NBK_CHECK(sync_far_base > 32'hFFFF_0000, "base of the wrapping sum");

    // Within one block, not on its start: no marker
    base_sync("within block 0", 32'h0000_8000, 7'd5, 1'b0);

    // A TRIG reported with a SYNC is in the new time base, base included, and
    // one reported a cycle earlier is in the old one
    c               = cycle;
    sync_commit     = c;
    sync_correction = 16'd100;
    sync_base     <= 32'h8765_4321;
    sync_far_base = 32'h8765_4321;
    send_sync(0, c, sync_correction, 7'd8, 1'b1);
    send_trig(1, c, 16'd200, 7'd30, 1'b1);
    wait_quiet();
    `NBK_CHECK_EQ(last_trig_time, far_time(c) - 32'd200, "trigger reported with a base SYNC");
    `NBK_CHECK_EQ(now, far_time(cycle), "tile time after the SYNC with a trigger");

    c = cycle;
    send_trig(1, c, 16'd200, 7'd31, 1'b1);
    sync_base <= 32'h0765_4321;
    send_sync(0, c, 16'd0, 7'd9, 1'b1, 1);
    wait_quiet();
    `NBK_CHECK_EQ(last_trig_time, far_time(c) - 32'd200,
                  "trigger reported a cycle before a base SYNC, in the old base");
    sync_commit     = c;
    sync_correction = 16'd0;
    sync_far_base   = 32'h0765_4321;
    `NBK_CHECK_EQ(now, far_time(cycle), "tile time after the later SYNC");

    // The base is taken in the report cycle: a change there is used, a change
    // one cycle later waits for the next load
    sync_base       <= 32'h0100_0000;
    sync_far_base   = 32'h0100_0000;
    sync_commit     = cycle + 10;
    sync_correction = 16'd0;
    report_at       = sync_commit + link_delay[0] + own_drift[0] + FIELD_LATENCY;
    send_sync(0, sync_commit, sync_correction, 7'd16, 1'b1);
    while (cycle < report_at) @(negedge clk);
    sync_base     <= 32'h0200_0000;
    sync_far_base = 32'h0200_0000;
    wait_quiet();
    `NBK_CHECK_EQ(now, far_time(cycle), "base changed in the report cycle");
    `NBK_CHECK_EQ(now[31:24], 8'h02, "block of the base changed in the report cycle");

    sync_commit     = cycle + 10;
    report_at       = sync_commit + link_delay[0] + own_drift[0] + FIELD_LATENCY;
    send_sync(0, sync_commit, sync_correction, 7'd17, 1'b1);
    while (cycle < report_at + 1) @(negedge clk);
    sync_base <= 32'h0300_0000;
    wait_quiet();
    `NBK_CHECK_EQ(now, far_time(cycle), "base changed the cycle after the report");
    `NBK_CHECK_EQ(now[31:24], 8'h02, "block of the base changed the cycle after the report");

    `NBK_CHECK_EQ(sync_count, 9, "syncs applied");
    `NBK_CHECK_EQ(trig_count, 2, "triggers passed to the matcher");
    `NBK_CHECK(marker_count >= 6, "time markers seen");
  endtask

  // MODE.fine. A SYNC on port 0 whose load lands in cycle L = report + 3.
  // When change_at is 0 to 2, mode_fine is set to change_to from cycle
  // report + change_at on. The load takes the value held in cycle L - 3,
  // the report cycle, so a write executed in cycle L - 4 is in force.
  task automatic fine_sync(string what, bit [6:0] seq, int change_at, bit change_to,
                           bit expected);
    int report_at;
    int load_at;
    bit fine_before;
    sync_commit     = cycle + 10;
    sync_correction = 16'(20 + seq);
    report_at       = sync_commit + link_delay[0] + own_drift[0] + FIELD_LATENCY;
    load_at         = report_at + LOAD_LATENCY;
    send_sync(0, sync_commit, sync_correction, seq, 1'b1);
    if (change_at >= 0) begin
      while (cycle < report_at + change_at) @(negedge clk);
      mode_fine <= change_to;
    end
    while (cycle < load_at - 1) @(negedge clk);
    #1;
    fine_before = fine_active;
    `NBK_CHECK_EQ(sync_load, 1'b0, {what, ": no load before its cycle"});
    @(negedge clk);
    #1;
    `NBK_CHECK_EQ(sync_load, 1'b1, {what, ": load in the expected cycle"});
    `NBK_CHECK_EQ(fine_active, expected, {what, ": fine_active from the load"});
    `NBK_CHECK_EQ(force_fine, expected, {what, ": force_fine from the load"});
    `NBK_CHECK_EQ(inject_fine, expected, {what, ": inject_fine from the load"});
    `NBK_CHECK_EQ(edge_fine, fine_before, {what, ": edge_fine at the load"});
    cycles(2);
    #1;
    `NBK_CHECK_EQ(edge_fine, expected, {what, ": edge_fine two cycles after the load"});
    wait_quiet();
  endtask

  task automatic test_fine();
    int fired;
    failover_mask <= 4'b0001;
    command_mask  <= 4'b0000;
    port_up       <= 4'b0001;
    link_delay = '{3, 3, 3, 3};
    link_skew  = '{0, 0, 0, 0};
    far_drift  = '{0, 0, 0, 0};
    own_drift  = '{0, 0, 0, 0};
    far_alive  = '{1, 0, 0, 0};
    cycles(20);
    `NBK_CHECK_EQ(fine_active, 1'b0, "fine_active after reset");
    pulse_probe(0);
    wait_quiet();

    // A write alone changes nothing, in either direction
    mode_fine <= 1'b1;
    cycles(100);
    `NBK_CHECK_EQ(fine_active, 1'b0, "fine_active after a MODE.fine write alone");
    fine_sync("first load with fine on", 7'd1, -1, 1'b0, 1'b1);
    mode_fine <= 1'b0;
    cycles(100);
    `NBK_CHECK_EQ(fine_active, 1'b1, "fine_active after clearing MODE.fine alone");

    // The value held in the report cycle is taken, one held from the cycle
    // after waits for the next load, both ways
    mode_fine <= 1'b1;
    fine_sync("cleared in the report cycle", 7'd2, 0, 1'b0, 1'b0);
    fine_sync("set a cycle after the report", 7'd3, 1, 1'b1, 1'b0);
    fine_sync("next load after the late set", 7'd4, -1, 1'b0, 1'b1);
    fine_sync("cleared a cycle after the report", 7'd5, 1, 1'b0, 1'b1);
    fine_sync("set two cycles after the report", 7'd6, 2, 1'b1, 1'b0);
    fine_sync("next load after the set", 7'd7, -1, 1'b0, 1'b1);
    fine_sync("kept on", 7'd8, -1, 1'b0, 1'b1);

    // Toggling without a load changes nothing
    for (int i = 0; i < 20; i++) begin
      mode_fine <= i[0];
      @(negedge clk);
    end
    mode_fine <= 1'b1;
    cycles(10);
    `NBK_CHECK_EQ(fine_active, 1'b1, "fine_active after toggling MODE.fine without a load");

    // Periodic and injection triggers carry the value in force
    fired  = force_count;
    period       <= 32'd256;
    src_periodic <= 1'b1;
    inj_time     <= now + 32'd300;
    src_inject   <= 1'b1;
    cycles(600);
    src_periodic <= 1'b0;
    src_inject   <= 1'b0;
    `NBK_CHECK(force_count - fired >= 2, "periodic triggers with fine time in force");
    `NBK_CHECK_EQ(inject_count, 1, "injection with fine time in force");

    mode_fine <= 1'b0;
    fine_sync("off again", 7'd9, -1, 1'b0, 1'b0);
    `NBK_CHECK_EQ(sync_count, 9, "syncs applied");
  endtask

  initial begin
    string       name;
    int unsigned seed;
    seed = nbk_tb_pkg::tb_seed();
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", name)) name = "basic";
    for (int p = 0; p < PORTS; p++) begin
      wait_sync[p]  = -1;
      wait_trig[p]  = -1;
      wait_reply[p] = -1;
      wait_probe[p] = -1;
      wait_all[p]   = -1;
    end

    // Reset is released at a rising edge, as nbk_reset_sync does
    cycles(8);
    @(posedge clk);
    rst     <= 1'b0;
    running <= 1'b1;
    release_cycle = cycle + 1;
    @(negedge clk);

    case (name)
      "basic":  test_basic();
      "marker": test_marker();
      "stale":  test_stale();
      "base":   test_base();
      "fine":   test_fine();
      default:  `NBK_ERROR($sformatf("unknown test %s", name));
    endcase

    `NBK_CHECK_EQ(reports.size(), 0, "reports left");
    for (int p = 0; p < PORTS; p++) begin
      `NBK_CHECK_EQ(forwards[KIND_SYNC][p].size(), 0, "SYNC forwards left");
      `NBK_CHECK_EQ(forwards[KIND_TRIG][p].size(), 0, "TRIG forwards left");
      `NBK_CHECK_EQ(replies[p].size(), 0, "replies left");
    end
    `NBK_FINISH;
  end

endmodule
