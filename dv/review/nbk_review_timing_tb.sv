// Probe, picker move and sync on one port of the timing unit
`include "nbk_tb.svh"

module nbk_review_timing_tb;

  `include "nbk_defs.vh"

  localparam int PORTS = NBK_NUM_PORTS;
  localparam int PORT = 0;
  localparam int LINK_DELAY = 5;

  // Receiver model: a field group is reported this long after its arrival
  // edge (five characters and the synchronizer)
  localparam int FIELD_LATENCY = 5 * NBK_CLOCKS_PER_CHAR + 12;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  nbk_tb_watchdog #(.DEFAULT_CYCLES(200000)) u_watchdog (.clk(clk));

  // Unit under test
  logic [        31:0] now;
  logic [         1:0] epoch;
  logic [        15:0] res_time;
  logic [        31:0] edge_time;
  logic [         1:0] edge_epoch;
  logic                force_fire;
  logic [        31:0] force_time;
  logic [         1:0] force_epoch;
  logic                inject_fire;
  logic [        31:0] inject_time;
  logic [         1:0] inject_epoch;
  logic                edge_fine;
  logic                force_fine;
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
  logic [        31:0] period = NBK_RST_PERIOD;
  logic                src_periodic = 1'b0;
  logic [        31:0] inj_time = '0;
  logic                src_inject = 1'b0;
  logic [        31:0] sync_base = '0;
  logic                mode_fine = 1'b0;
  logic [   PORTS-1:0] m_sync_valid;
  logic [   PORTS-1:0] m_sync_ready = '1;
  logic [PORTS*16-1:0] m_sync_age;
  logic [PORTS*16-1:0] m_sync_arrival;
  logic [ PORTS*7-1:0] m_sync_id;
  logic [   PORTS-1:0] m_trig_req_valid;
  logic [   PORTS-1:0] m_trig_req_ready = '1;
  logic [PORTS*16-1:0] m_trig_req_age;
  logic [PORTS*16-1:0] m_trig_req_arrival;
  logic [ PORTS*7-1:0] m_trig_req_id;
  logic [   PORTS-1:0] m_reply_valid;
  logic [   PORTS-1:0] m_reply_ready = '1;
  logic [PORTS*16-1:0] m_reply_arrival;
  logic [ PORTS*7-1:0] m_reply_drift;
  logic [   PORTS-1:0] m_probe_valid;
  logic [   PORTS-1:0] m_probe_ready = '0;
  logic [   PORTS-1:0] m_probe_all_valid;
  logic [   PORTS-1:0] m_probe_all_ready = '1;

  nbk_timing u_timing (.*);

  // Link state of the modelled port: real delay each way and both drift counters
  int delay_out;
  int delay_in;
  logic signed [7:0] own_drift;
  logic signed [7:0] far_drift;

  // Delay the timing unit should hold after the last probe, from the spec equations
  logic [15:0] expected_delay;
  logic expected_asym;
  int unsigned seed;
  logic [6:0] sync_sequence;

  task automatic cycle(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_unit();
    rst = 1'b1;
    cycle(8);
    rst = 1'b0;
    cycle(4);
  endtask

  task automatic set_own_drift(logic signed [7:0] value);
    own_drift = value;
    port_drift[8*PORT+:8] = value;
  endtask

  task automatic report_group(logic [2:0] kind, logic [15:0] value, logic [6:0] id,
                              logic [15:0] arrival);
    while (res_time != 16'(arrival + FIELD_LATENCY)) cycle();
    kg_valid[PORT] = 1'b1;
    kg_type[3*PORT+:3] = kind;
    kg_value[16*PORT+:16] = value;
    kg_id[7*PORT+:7] = id;
    kg_arrival[16*PORT+:16] = arrival;
    kg_drift[8*PORT+:8] = own_drift;
    cycle();
    kg_valid[PORT] = 1'b0;
  endtask

  // Probe: commit at a character boundary, reply from the far end after a
  // random turnaround, then compare DELAY with the prober's equations
  task automatic probe(string label);
    logic [15:0] commit;
    logic [15:0] turnaround;
    logic [15:0] arrival;
    logic [15:0] sum;
    logic [17:0] seen;

    probe_request[PORT] = 1'b1;
    cycle();
    probe_request[PORT] = 1'b0;
    for (int wait_cycles = 0; !m_probe_valid[PORT]; wait_cycles++) begin
      if (wait_cycles > 100) begin
        `NBK_ERROR($sformatf("%s: no probe request to the transmitter", label));
        return;
      end
      cycle();
    end
    cycle($urandom_range(0, NBK_CLOCKS_PER_CHAR - 1));
    commit = res_time;
    m_probe_ready[PORT] = 1'b1;
    probe_commit_valid[PORT] = 1'b1;
    probe_commit_time[16*PORT+:16] = commit;
    cycle();
    m_probe_ready[PORT] = 1'b0;
    probe_commit_valid[PORT] = 1'b0;

    turnaround = 16'($urandom_range(2 * NBK_CLOCKS_PER_CHAR, 12 * NBK_CLOCKS_PER_CHAR));
    arrival = commit + 16'(delay_out) + turnaround + 16'(delay_in);
    report_group(NBK_KGROUP_PROBE_REPLY, turnaround, far_drift[6:0], arrival);

    sum = arrival - commit - turnaround - 16'(signed'(far_drift[6:0])) - 16'(own_drift);
    expected_delay = 16'($signed(sum) >>> 1);
    expected_asym = sum[0];
    cycle(10);
    seen = port_delay[18*PORT+:18];
    `NBK_CHECK(seen[17], $sformatf("%s: DELAY.valid after the reply", label));
    `NBK_CHECK_EQ(seen[16], expected_asym, $sformatf("%s: DELAY.asym", label));
    `NBK_CHECK_EQ(seen[15:0], expected_delay, $sformatf("%s: DELAY", label));
  endtask

  // SYNC with correction 0 from the far end. The correct tile time is the far
  // end's count since its commit edge, so t(e) = real delay + (e - a).
  task automatic sync(string label);
    logic [15:0] arrival;
    logic [15:0] model_age;
    logic [31:0] expected;
    int wait_cycles;

    model_age = expected_delay + 16'(own_drift);
    `NBK_CHECK_EQ(model_age, 16'(delay_in),
                  $sformatf("%s: test model, effective delay against the real one", label));

    arrival = res_time + 16'(3);
    sync_sequence = sync_sequence + 7'd1;
    report_group(NBK_KGROUP_SYNC, 16'd0, sync_sequence, arrival);
    for (wait_cycles = 0; !sync_load && wait_cycles < 20; wait_cycles++) cycle();
    `NBK_CHECK(sync_load, $sformatf("%s: SYNC loaded the tile time", label));
    cycle(2);
    repeat (4) begin
      expected = 32'(delay_in) + 32'(16'(res_time - arrival));
      `NBK_CHECK_EQ(now, expected, $sformatf("%s: tile time after the sync (real delay %0d)",
                                             label, delay_in));
      cycle();
    end
  endtask

  task automatic start_link(string label);
    reset_unit();
    delay_out = LINK_DELAY;
    delay_in = LINK_DELAY;
    set_own_drift(8'sd0);
    far_drift = 8'sd0;
    port_up[PORT] = 1'b1;
    failover_mask[PORT] = 1'b1;
    cycle(20);
    probe({label, ", first probe"});
    sync({label, ", sync after the first probe"});
  endtask

  // Own receiver re-picks one sample later: the far-to-near delay grew by one
  task automatic case_own_later();
    start_link("own picker later");
    delay_in = LINK_DELAY + 1;
    set_own_drift(8'sd1);
    cycle(100);
    sync("own picker later, sync before the second probe");
    probe("own picker later, second probe");
    sync("own picker later, sync after the second probe");
  endtask

  // Far receiver moved one sample earlier: the near-to-far delay shrank by one
  task automatic case_far_earlier();
    start_link("far picker earlier");
    delay_out = LINK_DELAY - 1;
    far_drift = -8'sd1;
    cycle(100);
    probe("far picker earlier, second probe");
    sync("far picker earlier, sync after the second probe");
  endtask

  // Both receivers moved one sample later
  task automatic case_both_later();
    start_link("both pickers later");
    delay_out = LINK_DELAY + 1;
    delay_in = LINK_DELAY + 1;
    far_drift = 8'sd1;
    set_own_drift(8'sd1);
    cycle(100);
    probe("both pickers later, second probe");
    sync("both pickers later, sync after the second probe");
  endtask

  initial begin
    seed = nbk_tb_pkg::tb_seed();
    void'($urandom(seed));
    sync_sequence = 7'($urandom);
    case_own_later();
    case_far_earlier();
    case_both_later();
    $display("probe after a picker move: %0d checks, %0d errors",
             nbk_tb_pkg::check_count, nbk_tb_pkg::error_count);
    `NBK_FINISH;
  end

endmodule
