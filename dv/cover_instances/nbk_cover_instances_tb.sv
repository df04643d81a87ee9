// Two instances of each chip-level cover module, driven with different values
module nbk_cover_instances_tb;

  import "DPI-C" function void cover_expect(input string instance_name, input string point,
                                            input int count);

  localparam int EVENTS = 200;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = !clk;

  nbk_tb_watchdog #(.DEFAULT_CYCLES(20000)) u_watchdog (.clk(clk));

  // Channel covers
  logic [1:0] readout      [2];
  logic       cross_start  [2];
  logic       self_start   [2];
  logic       force_start  [2];
  logic       inject_go    [2];
  logic       hit_complete [2];
  logic [1:0] hit_samples  [2];

  // Packet covers, one port each
  logic        packet_valid[2];
  logic [63:0] packet_data [2];
  logic [ 1:0] packet_kind [2];

  // Transmitter covers
  logic       boundary[2];
  logic [1:0] port_mode[2];

  for (genvar side = 0; side < 2; side++) begin : g_side
    nbk_channel_cover u_channel_cover (
        .clk         (clk),
        .rst         (rst),
        .readout     (readout[side]),
        .cross_start (cross_start[side]),
        .self_start  (self_start[side]),
        .force_start (force_start[side]),
        .inject_go   (inject_go[side]),
        .hit_complete(hit_complete[side]),
        .hit_samples (hit_samples[side])
    );

    nbk_chip_packet_cover u_packet_cover (
        .clk  (clk),
        .rst  (rst),
        .valid(packet_valid[side]),
        .ready(1'b1),
        .data (packet_data[side]),
        .kind (packet_kind[side])
    );

    nbk_link_tx_cover u_link_tx_cover (
        .clk         (clk),
        .rst         (rst),
        .boundary    (boundary[side]),
        .mode_reg    (port_mode[side]),
        .s_loop_valid(1'b0),
        .xoff_wait   (1'b0)
    );
  end

  // Expected counts, by instance and point
  int expected[2][string];

  function automatic void count(int side, string point);
    if (expected[side].exists(point)) expected[side][point]++;
    else expected[side][point] = 1;
  endfunction

  function automatic void idle();
    for (int side = 0; side < 2; side++) begin
      cross_start[side]  = 1'b0;
      self_start[side]   = 1'b0;
      force_start[side]  = 1'b0;
      inject_go[side]    = 1'b0;
      hit_complete[side] = 1'b0;
      packet_valid[side] = 1'b0;
      boundary[side]     = 1'b0;
    end
  endfunction

  localparam string READOUT_NAMES[3] = '{"streaming", "triggered", "combined"};
  localparam string SOURCE_NAMES[4] = '{"cross_trigger", "self_trigger", "periodic", "injection"};
  localparam string SAMPLE_NAMES[4] = '{"one", "two", "three", "four"};
  localparam string INDEX_NAMES[4] = '{"first", "second", "third", "fourth"};
  localparam string MODE_NAMES[3] = '{"normal", "loopback", "prbs"};
  localparam string CLASS_NAMES[16] = '{
      "conv_timeout", "late_done", "channel_drop", "buffer_drop", "packet_crc", "field_crc",
      "code", "hop_kill", "lock_lost", "failover", "fifo_overflow", "stale_epoch",
      "run_saturated", "prbs", "packet_abort", "trigger"};

  // Each side keeps to its own half of every coverpoint, so a bin counted by
  // the wrong instance shows up as a wrong total. The first side takes
  // streaming and triggered readout with the trigger sources, one or two
  // samples, sample indices 0 and 1, error classes 0 to 7, hits, time
  // markers and normal mode. The second side takes the rest.
  task automatic channel_event(int side);
    int mode;
    int source;
    int samples;
    mode    = side == 0 ? $urandom_range(1) : 2;
    source  = side == 0 ? $urandom_range(1) : 2 + $urandom_range(1);
    samples = 2 * side + $urandom_range(1);
    readout[side] = 2'(mode);

    case (source)
      0: cross_start[side] = 1'b1;
      1: self_start[side] = 1'b1;
      2: force_start[side] = 1'b1;
      default: inject_go[side] = 1'b1;
    endcase
    count(side, {"cg_readout_source.readout_x_source.", READOUT_NAMES[mode], "_x_",
                 SOURCE_NAMES[source]});
    count(side, {"cg_readout_source.readout_mode.", READOUT_NAMES[mode]});
    count(side, {"cg_readout_source.source.", SOURCE_NAMES[source]});

    // A hit completes in some cycles, not necessarily with the start
    if ($urandom_range(1) != 0) begin
      hit_complete[side] = 1'b1;
      hit_samples[side]  = 2'(samples);
      count(side, {"cg_hit_samples.samples.", SAMPLE_NAMES[samples]});
    end else begin
      hit_samples[side] = 2'(3 - samples);
    end
  endtask

  task automatic packet_event(int side);
    int choice;
    int index;
    int error_class;
    logic [63:0] data;
    data = {$urandom, $urandom};
    data[63:59] = 5'd0;
    choice = $urandom_range(2);
    index = 2 * side + $urandom_range(1);
    error_class = 8 * side + $urandom_range(7);
    packet_valid[side] = 1'b1;

    // A forwarded hit counts nowhere
    if (choice == 0 && $urandom_range(3) == 0) begin
      packet_kind[side] = 2'd1 + 2'(side);
      data[63:59] = 5'd1 + 5'($urandom_range(30));
      packet_data[side] = data;
      return;
    end

    if (choice == 0) begin
      packet_kind[side] = 2'd1 + 2'(side);
      data[13:12] = 2'(index);
      count(side, side == 0 ? "cg_packet_type.packet.hit" : "cg_packet_type.packet.tagged_hit");
      count(side, {"cg_sample_index.index.", INDEX_NAMES[index]});
    end else if (choice == 1) begin
      packet_kind[side] = 2'd0;
      data[51:49] = 3'd5;
      data[48:45] = 4'(error_class);
      count(side, "cg_packet_type.packet.error_report");
      count(side, {"cg_error_class.class_code.", CLASS_NAMES[error_class]});
    end else if (side == 0) begin
      packet_kind[side] = 2'd0;
      data[51:49] = 3'd0;
      count(side, "cg_packet_type.packet.time_marker");
    end else begin
      // Commands are counted when forwarded, so the hop count is not zero
      packet_kind[side] = 2'd0;
      data[51:49] = 3'd6;
      data[63:59] = 5'd1 + 5'($urandom_range(30));
      count(side, "cg_packet_type.packet.command");
    end
    packet_data[side] = data;
  endtask

  task automatic boundary_event(int side);
    int mode;
    mode = side == 0 ? 0 : 1 + $urandom_range(1);
    boundary[side]  = 1'b1;
    port_mode[side] = 2'(mode);
    count(side, {"cg_port_mode.mode.", MODE_NAMES[mode]});
  endtask

  initial begin
    idle();
    for (int side = 0; side < 2; side++) begin
      readout[side]     = 2'd0;
      hit_samples[side] = 2'd0;
      packet_data[side] = '0;
      packet_kind[side] = 2'd0;
      port_mode[side]   = 2'd0;
    end

    // Events before and in reset reach nothing
    repeat (2) @(negedge clk);
    packet_valid[0] = 1'b1;
    cross_start[1]  = 1'b1;
    @(negedge clk);
    idle();
    repeat (3) @(negedge clk);
    rst = 1'b0;

    // Both sides in the same cycles, and each side alone
    for (int step = 0; step < EVENTS; step++) begin
      bit first;
      bit second;
      first  = $urandom_range(3) != 0;
      second = $urandom_range(3) != 0;
      @(negedge clk);
      idle();
      for (int side = 0; side < 2; side++) begin
        if (side == 0 ? first : second) begin
          if ($urandom_range(2) != 0) channel_event(side);
          if ($urandom_range(2) != 0) packet_event(side);
          if ($urandom_range(2) != 0) boundary_event(side);
        end
      end
    end
    @(negedge clk);
    idle();
    repeat (3) @(negedge clk);

    for (int side = 0; side < 2; side++) begin
      foreach (expected[side][point]) begin
        cover_expect(side == 0 ? "g_side[0]" : "g_side[1]", point, expected[side][point]);
      end
    end

    // The counts are compared after the run, when the simulation loop has
    // written the coverage data
    $display("stimulus done: %0d points from g_side[0], %0d from g_side[1]", expected[0].num(),
             expected[1].num());
    $finish;
  end

endmodule
