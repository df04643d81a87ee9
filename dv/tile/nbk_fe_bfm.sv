`timescale 1ps / 1ps

// Analog front end of one chip: discriminators and SAR converters
module nbk_fe_bfm #(
  parameter int CHIP = 0,
  parameter int NCH = nbk_tile_pkg::NBK_NUM_CHANNELS
) (
  input  logic                                   clk,
  input  logic                                   rst_n,
  output logic [NCH-1:0] disc,
  input  logic [NCH-1:0] adc_start,
  output logic [NCH-1:0] adc_done,
  output logic [NCH*8-1:0] adc_code
);
  import nbk_tile_pkg::*;

  bit pending [NCH];
  longint start_at [NCH];
  longint done_at [NCH];
  logic [7:0] code_at [NCH];
  logic [NCH-1:0] start_seen = '0;

  // adc_start holds its power-up value until the chip's first reset has taken
  // effect, so it is read only from the cycle after the first edge that
  // follows a fall of rst_n
  bit reset_fell = 0;
  bit start_valid = 0;

  always @(negedge rst_n) reset_fell = 1;

  initial begin
    disc = '0;
    adc_done = '0;
    adc_code = '0;
    adc_min_cycles[CHIP] = 1;
    adc_max_cycles[CHIP] = 20;
  end

  // Discriminator pulses, each placed inside its requested cycle
  task automatic drive_pulse(disc_request_t r);
    /* verilator lint_off ZERODLY */
    #(longint'(r.offset_ps));
    disc[r.channel] = 1'b1;
    #(longint'(r.high_cycles) * CLK_PERIOD_PS);
    disc[r.channel] = 1'b0;
    /* verilator lint_on ZERODLY */
  endtask

  always @(posedge clk) begin
    automatic longint when = now_edge();
    automatic int i = 0;
    while (i < disc_requests[CHIP].size()) begin
      if (disc_requests[CHIP][i].when == when) begin
        automatic disc_request_t r = disc_requests[CHIP][i];
        disc_requests[CHIP].delete(i);
        fork
          drive_pulse(r);
        join_none
      end else begin
        if (disc_requests[CHIP][i].when < when)
          fail($sformatf("chip %0d: discriminator request for past cycle %0d", CHIP,
                         disc_requests[CHIP][i].when));
        i++;
      end
    end
  end

  // Converters: adc_start high in cycle s is seen at edge s + 1; the answer is
  // high in cycle m = s + conversion time, at the earliest s + 1
  always @(posedge clk) begin
    automatic longint when = now_edge();
    adc_done <= '0;
    for (int c = 0; c < NCH; c++) begin
      if (start_valid && adc_start[c] === 1'b1) begin
        if (start_seen[c])
          fail($sformatf("chip %0d channel %0d: adc_start high for two cycles", CHIP, c));
        pending[c] = 1;
        start_at[c] = when - 1;
        done_at[c] = when - 1 + longint'($urandom_range(adc_max_cycles[CHIP],
                                                         adc_min_cycles[CHIP]));
        code_at[c] = 8'($urandom);
      end
      start_seen[c] = start_valid && adc_start[c] === 1'b1;
      if (late_done_due(c, when)) begin
        adc_done[c] <= 1'b1;
        adc_code[8*c+:8] <= 8'($urandom);
      end
      if (pending[c] && done_at[c] == when) begin
        pending[c] = 0;
        adc_done[c] <= 1'b1;
        adc_code[8*c+:8] <= code_at[c];
        conversions[CHIP].push_back('{channel: c, start_when: start_at[c], done_when: when,
                                      code: code_at[c]});
      end
    end
    if (reset_fell) start_valid = 1;
  end

  // A late_done_requests entry is when * 64 + channel: adc_done high in cycle
  // `when` on a channel that may have no conversion running
  function automatic bit late_done_due(int c, longint when);
    foreach (late_done_requests[CHIP][i])
      if (longint'(late_done_requests[CHIP][i]) == when * 64 + longint'(c)) begin
        late_done_requests[CHIP].delete(i);
        return 1;
      end
    return 0;
  endfunction

  function automatic void clear();
    foreach (pending[c]) pending[c] = 0;
  endfunction

endmodule
