`timescale 1ps / 1ps

// DLL of the analog half: clk delayed by 1/4, 2/4 and 3/4 of a period
module nbk_dll_model #(
    parameter longint       PERIOD_PS     = 15625,
    parameter int           OFFSET_1_PS   = 0,
    parameter int           OFFSET_2_PS   = 0,
    parameter int           OFFSET_3_PS   = 0,
    parameter bit     [2:0] NEVER_STARTED = 3'b000
) (
    input  logic       clk,
    output logic [2:0] clk_phase
);

  // A stopped phase ends its current half period first, so stopping it
  // never makes an extra edge. A phase that never started stays low.
  typedef enum int {
    RUNNING,
    STOPPED_HIGH,
    STOPPED_LOW,
    NEVER_STARTED_MODE
  } mode_t;

  // Set by initializers, so that a testbench may change them at time 0
  mode_t mode[1:3] = '{
      NEVER_STARTED[0] ? NEVER_STARTED_MODE : RUNNING,
      NEVER_STARTED[1] ? NEVER_STARTED_MODE : RUNNING,
      NEVER_STARTED[2] ? NEVER_STARTED_MODE : RUNNING
  };
  int offset_ps[1:3] = '{OFFSET_1_PS, OFFSET_2_PS, OFFSET_3_PS};
  longint rises[1:3] = '{0, 0, 0};

  initial clk_phase = 3'b000;

  function automatic longint nominal_delay(int phase);
    return (phase * PERIOD_PS + 2) / 4;
  endfunction

  // Delay after the clk edge, in [0, PERIOD_PS). A new offset is taken at the
  // next clk edge and a new mode at the next rise. An offset moved earlier by
  // more than half a period at once lets the rise come while the phase is still
  // high, and that period then has no rising edge.
  function automatic longint edge_delay(int phase);
    longint delay = (nominal_delay(phase) + offset_ps[phase]) % PERIOD_PS;
    return delay < 0 ? delay + PERIOD_PS : delay;
  endfunction

  // Run-time controls

  task automatic set_offset(int phase, int offset);
    offset_ps[phase] = offset;
  endtask

  task automatic stop_high(int phase);
    if (mode[phase] != NEVER_STARTED_MODE) mode[phase] = STOPPED_HIGH;
  endtask

  task automatic stop_low(int phase);
    if (mode[phase] != NEVER_STARTED_MODE) mode[phase] = STOPPED_LOW;
  endtask

  task automatic run(int phase);
    if (mode[phase] != NEVER_STARTED_MODE) mode[phase] = RUNNING;
  endtask

  task automatic never_start(int phase);
    if (rises[phase] != 0) $error("DLL model: phase %0d has already started", phase);
    else mode[phase] = NEVER_STARTED_MODE;
  endtask

  function automatic string phase_text(int phase);
    case (mode[phase])
      STOPPED_HIGH: return "stopped high";
      STOPPED_LOW: return "stopped low";
      NEVER_STARTED_MODE: return "never started";
      default:
      return $sformatf(
          "%s%0d ps",
          offset_ps[phase] < 0 ? "-" : "+",
          offset_ps[phase] < 0 ? -offset_ps[phase] : offset_ps[phase]
      );
    endcase
  endfunction

  // Edges
  // A phase moved onto the clk edge has a delay of 0 ps
  /* verilator lint_off ZERODLY */
  for (genvar phase = 1; phase <= 3; phase++) begin : g_phase
    always @(posedge clk) begin
      #(edge_delay(phase));
      case (mode[phase])
        RUNNING: begin
          // A phase left high by STOPPED_HIGH falls here and rises a period later
          if (clk_phase[phase-1]) clk_phase[phase-1] = 1'b0;
          else begin
            clk_phase[phase-1] = 1'b1;
            rises[phase]++;
          end
        end
        STOPPED_HIGH: begin
          if (!clk_phase[phase-1]) rises[phase]++;
          clk_phase[phase-1] = 1'b1;
        end
        default: ;
      endcase
    end

    always @(posedge clk_phase[phase-1]) begin
      #(PERIOD_PS / 2);
      if (mode[phase] != STOPPED_HIGH) clk_phase[phase-1] = 1'b0;
    end
  end
  /* verilator lint_on ZERODLY */

endmodule
