// Upstream port selection, hold and failover
//
// A ROUTE write with a non-zero failover mask selects the upstream port, which
// then stays until the next such write or a failover. Hold starts when the
// packet marked as the reply to the hold write leaves the local slot, or at
// once on failover, and ends with a ROUTE write that clears hold. After the
// release the local source is kept closed for a few cycles and then served
// alone until it has sent a reply, so the reply to the releasing write leads.
// Every failover queues a flush marker on the port it leaves, one slot per
// port, so back-to-back failovers leave a chain of markers. A marker that the
// transmitter has not taken by the release is dropped.
module nbk_route_ctrl #(
    parameter integer RELEASE_GUARD_CYCLES = 6
) (
    input wire clk,
    input wire rst,

    input wire       route_write,
    input wire [3:0] failover_mask,
    input wire       hold,
    input wire [3:0] port_up,

    input wire       mark_sent,
    input wire       reply_sent,
    input wire [3:0] flush_taken,
    input wire       report_taken,

    output wire       upstream_valid,
    output wire [1:0] upstream_port,
    output wire       hold_active,
    output wire       release_wait,
    output wire       upstream_stop,
    output wire       local_open_next,

    output wire       upstream_change,
    output wire [1:0] upstream_old,
    output wire [1:0] upstream_new,
    output wire       failover_event,

    output wire [ 3:0] flush_valid,
    output wire [ 7:0] flush_new,
    output wire        report_valid,
    output wire [ 1:0] report_port,
    output wire [15:0] report_count
);

  `include "nbk_defs.vh"

  localparam integer GUARD_W = $clog2(RELEASE_GUARD_CYCLES + 1);
  localparam [GUARD_W-1:0] GUARD_START = RELEASE_GUARD_CYCLES[GUARD_W-1:0];
  localparam [NBK_ERR_COUNT_W-1:0] COUNT_MAX = {NBK_ERR_COUNT_W{1'b1}};

  reg                           write_reg;
  reg                           valid_reg;
  reg     [     NBK_PORT_W-1:0] port_reg;
  reg                           seen_up_reg;
  reg                           stranded_reg;
  reg                           hold_reg;
  reg                           hold_next;
  reg                           release_wait_reg;
  reg     [        GUARD_W-1:0] guard_reg;
  reg     [        GUARD_W-1:0] guard_next;
  reg                           change_reg;
  reg     [     NBK_PORT_W-1:0] old_reg;
  reg                           failover_reg;
  reg                           report_reg;
  reg     [     NBK_PORT_W-1:0] report_port_reg;
  reg     [NBK_ERR_COUNT_W-1:0] report_count_reg;

  reg     [     NBK_PORT_W-1:0] chosen;
  reg     [     NBK_PORT_W-1:0] lowest;
  reg                           locked_found;
  reg     [     NBK_PORT_W-1:0] successor;
  reg                           successor_found;
  reg     [     NBK_PORT_W-1:0] candidate;
  integer                       index;
  integer                       step;

  // ROUTE write: lowest locked port of the mask, else the lowest port
  always @* begin
    chosen       = {NBK_PORT_W{1'b0}};
    lowest       = {NBK_PORT_W{1'b0}};
    locked_found = 1'b0;
    for (index = NBK_NUM_PORTS - 1; index >= 0; index = index - 1) begin
      if (failover_mask[index]) begin
        lowest = index[NBK_PORT_W-1:0];
        if (port_up[index]) begin
          chosen       = index[NBK_PORT_W-1:0];
          locked_found = 1'b1;
        end
      end
    end
    if (!locked_found) begin
      chosen = lowest;
    end
  end

  // Failover: next locked port of the mask after the current one, the current
  // one last, which only a stranded chip finds locked
  always @* begin
    successor       = port_reg;
    successor_found = 1'b0;
    candidate       = port_reg;
    for (step = 1; step <= NBK_NUM_PORTS; step = step + 1) begin
      candidate = candidate + 1'b1;
      if (!successor_found && failover_mask[candidate] && port_up[candidate]) begin
        successor_found = 1'b1;
        successor       = candidate;
      end
    end
  end

  // The failover mask and hold are read the cycle after the write, when the
  // register already holds the written value.
  wire mask_written = write_reg && (failover_mask != {NBK_NUM_PORTS{1'b0}});
  wire moved = mask_written && (!valid_reg || (chosen != port_reg));
  wire released = write_reg && !hold && hold_reg;
  wire lost = valid_reg && seen_up_reg && !port_up[port_reg];
  wire failover = !write_reg && (lost || stranded_reg) && successor_found;
  wire stranded = !write_reg && lost && !successor_found;

  always @* begin
    hold_next  = hold_reg;
    guard_next = (guard_reg != {GUARD_W{1'b0}}) ? guard_reg - 1'b1 : guard_reg;
    if (mark_sent && hold) begin
      hold_next = 1'b1;
    end
    if (failover || stranded) begin
      hold_next = 1'b1;
    end
    if (released) begin
      hold_next  = 1'b0;
      guard_next = GUARD_START;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      write_reg        <= 1'b0;
      valid_reg        <= 1'b0;
      port_reg         <= {NBK_PORT_W{1'b0}};
      seen_up_reg      <= 1'b0;
      stranded_reg     <= 1'b0;
      hold_reg         <= 1'b0;
      release_wait_reg <= 1'b0;
      guard_reg        <= {GUARD_W{1'b0}};
      change_reg       <= 1'b0;
      old_reg          <= {NBK_PORT_W{1'b0}};
      failover_reg     <= 1'b0;
      report_reg       <= 1'b0;
      report_port_reg  <= {NBK_PORT_W{1'b0}};
      report_count_reg <= {NBK_ERR_COUNT_W{1'b0}};
    end else begin
      write_reg    <= route_write;
      hold_reg     <= hold_next;
      guard_reg    <= guard_next;
      change_reg   <= 1'b0;
      failover_reg <= 1'b0;

      // Lost with no other locked port of the mask, until a port of the mask
      // locks or a ROUTE write takes over
      if (write_reg || failover) begin
        stranded_reg <= 1'b0;
      end else if (stranded) begin
        stranded_reg <= 1'b1;
      end

      // Upstream port
      if (moved) begin
        valid_reg   <= 1'b1;
        port_reg    <= chosen;
        seen_up_reg <= port_up[chosen];
        change_reg  <= valid_reg;
        old_reg     <= port_reg;
      end else if (failover) begin
        port_reg     <= successor;
        seen_up_reg  <= 1'b1;
        change_reg   <= 1'b1;
        old_reg      <= port_reg;
        failover_reg <= 1'b1;
      end else if (valid_reg && port_up[port_reg]) begin
        seen_up_reg <= 1'b1;
      end

      // Local source first after a release, until it has sent a reply
      if (released) begin
        release_wait_reg <= 1'b1;
      end else if (reply_sent || hold_next) begin
        release_wait_reg <= 1'b0;
      end

      // FAILOVER report for the new port, counting failovers not yet reported
      if (failover) begin
        report_reg      <= 1'b1;
        report_port_reg <= successor;
        if (report_reg && !report_taken) begin
          report_count_reg <= (report_count_reg == COUNT_MAX) ? COUNT_MAX : report_count_reg + 1'b1;
        end else begin
          report_count_reg <= {{(NBK_ERR_COUNT_W - 1) {1'b0}}, 1'b1};
        end
      end else if (report_taken) begin
        report_reg <= 1'b0;
      end
    end
  end

  // Flush markers, one slot per old port, dropped at the release. A marker
  // waits through a soft reset of its port, whose transmitter takes nothing
  // until the reset ends. A second failover away from a port whose marker has
  // not started replaces it, because the newer marker follows everything the
  // older one would have followed.
  genvar slot;

  generate
    for (slot = 0; slot < NBK_NUM_PORTS; slot = slot + 1) begin : g_flush
      reg                  flush_reg;
      reg [NBK_PORT_W-1:0] flush_new_reg;

      always @(posedge clk) begin
        if (rst) begin
          flush_reg     <= 1'b0;
          flush_new_reg <= {NBK_PORT_W{1'b0}};
        end else if (failover && (port_reg == slot)) begin
          flush_reg     <= 1'b1;
          flush_new_reg <= successor;
        end else if (flush_taken[slot] || released) begin
          flush_reg <= 1'b0;
        end
      end

      assign flush_valid[slot]                      = flush_reg && !released;
      assign flush_new[slot*NBK_PORT_W+:NBK_PORT_W] = flush_new_reg;
    end
  endgenerate

  assign upstream_valid  = valid_reg;
  assign upstream_port   = port_reg;
  assign hold_active     = hold_reg;
  assign release_wait    = release_wait_reg;
  // Close the upstream input in the failover cycle itself, because hold and
  // the new port are seen only from the next edge
  assign upstream_stop   = failover;
  assign local_open_next = !hold_next && (guard_next == {GUARD_W{1'b0}});
  assign upstream_change = change_reg;
  assign upstream_old    = old_reg;
  assign upstream_new    = port_reg;
  assign failover_event  = failover_reg;
  assign report_valid    = report_reg;
  assign report_port     = report_port_reg;
  assign report_count    = report_count_reg;

endmodule
