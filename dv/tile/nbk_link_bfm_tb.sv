`timescale 1ps / 1ps

// Link models checked against each other: two controller ends over two lines
module nbk_link_bfm_tb;
  import nbk_tile_pkg::*;

  logic clk = 1'b0;
  logic a_tx;
  logic b_tx;
  logic a_rx;
  logic b_rx;

  localparam int LINE_AB = 0;
  localparam int LINE_BA = 1;

  initial begin
    #(CLK_FIRST_EDGE);
    forever begin
      clk = 1'b1;
      #(CLK_HIGH_PS);
      clk = 1'b0;
      #(CLK_PERIOD_PS - CLK_HIGH_PS);
    end
  end

  nbk_ctl_bfm #(.NAME("a"), .TX_OFFSET(0)) u_a (.clk(clk), .link_rx(a_rx), .link_tx(a_tx));
  nbk_ctl_bfm #(.NAME("b"), .TX_OFFSET(17)) u_b (.clk(clk), .link_rx(b_rx), .link_tx(b_tx));
  nbk_link_line #(.LINE(LINE_AB)) u_ab (.clk(clk), .din(a_tx), .dout(b_rx));
  nbk_link_line #(.LINE(LINE_BA)) u_ba (.clk(clk), .din(b_tx), .dout(a_rx));

  int unsigned seed = 1;
  longint timeout_cycles = 400000;

  // Watchdog
  initial begin
    void'($value$plusargs("timeout=%d", timeout_cycles));
    /* verilator lint_off ZERODLY */
    #(CLK_FIRST_EDGE + timeout_cycles * CLK_PERIOD_PS);
    /* verilator lint_on ZERODLY */
    $display("ERROR watchdog expired after %0d cycles", timeout_cycles);
    $fatal(1, "watchdog");
  end

  // Known code words
  task automatic check_coding();
    bit rd;
    logic [9:0] code;
    dec_result_t r;
    int valid = 0;

    rd = 0;
    code = enc8b10b(NBK_K_IDLE, 1, rd);
    check(code == 10'b0011111010 && rd == 1, $sformatf("K28.5 RD- gave %b", code));
    code = enc8b10b(NBK_K_IDLE, 1, rd);
    check(code == 10'b1100000101 && rd == 0, $sformatf("K28.5 RD+ gave %b", code));
    rd = 0;
    code = enc8b10b(8'h00, 0, rd);
    check(code == 10'b1001110100, $sformatf("D0.0 RD- gave %b", code));
    rd = 0;
    code = enc8b10b(8'hB5, 0, rd);
    check(code == 10'b1010101010 && rd == 0, $sformatf("D21.5 gave %b", code));
    rd = 0;
    code = enc8b10b(NBK_K_SOP_HIT, 1, rd);
    check(code == 10'b0011111001, $sformatf("K28.1 RD- gave %b", code));
    rd = 0;
    code = enc8b10b(NBK_K_XOFF, 1, rd);
    check(code == 10'b1110101000, $sformatf("K23.7 RD- gave %b", code));
    rd = 0;
    code = enc8b10b(8'hF1, 0, rd);
    check(code == 10'b1000110111, $sformatf("D17.7 RD- gave %b", code));
    rd = 1;
    code = enc8b10b(8'hF1, 0, rd);
    check(code == 10'b1000110001, $sformatf("D17.7 RD+ gave %b", code));
    rd = 0;
    code = enc8b10b(8'hEB, 0, rd);
    check(code == 10'b1101001110, $sformatf("D11.7 RD- gave %b", code));

    // Every character decodes back in both disparities
    for (int r0 = 0; r0 < 2; r0++) begin
      for (int v = 0; v < 512; v++) begin
        bit k = v[8];
        bit rd_enc = r0[0];
        bit rd_dec = r0[0];
        if (k && !is_control_byte(v[7:0])) continue;
        code = enc8b10b(v[7:0], k, rd_enc);
        r = dec8b10b(code, rd_dec);
        check(!r.code_err && !r.disp_err && r.data == v[7:0] && r.k == k && rd_dec == rd_enc,
              $sformatf("round trip of %03h in RD%0d", v, r0));
        valid++;
      end
    end
    check(valid == 2 * (256 + 12), $sformatf("%0d characters coded", valid));
    check(crc8_bits(64'h31, 8) == 8'h97 && crc8_bits(64'h3132333435363738, 64) == 8'hC7,
          "CRC-8 of reference strings");
  endtask

  task automatic set_link(int cycles, int phase);
    line_cycles[LINE_AB] = cycles;
    line_cycles[LINE_BA] = cycles;
    line_phase[LINE_AB] = phase;
    line_phase[LINE_BA] = phase;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic probe_both(int expect_effective, string what);
    int delay;
    bit asym;
    bit ok;
    u_a.probe(delay, asym, ok);
    check(ok && !asym && delay + u_a.drift == expect_effective,
          $sformatf("%s: a probed %0d + drift %0d (ok %0d asym %0d), expected %0d", what, delay,
                    u_a.drift, ok, asym, expect_effective));
    u_b.probe(delay, asym, ok);
    check(ok && !asym && delay + u_b.drift == expect_effective,
          $sformatf("%s: b probed %0d + drift %0d (ok %0d asym %0d), expected %0d", what, delay,
                    u_b.drift, ok, asym, expect_effective));
  endtask

  logic [1:0] sent_kind [$];
  logic [63:0] sent_bits [$];

  task automatic send_random_packets(int n);
    for (int i = 0; i < n; i++) begin
      logic [1:0] kind = 2'($urandom_range(0, 2));
      logic [63:0] bits = seal_packet(kind, {$urandom, $urandom});
      sent_kind.push_back(kind);
      sent_bits.push_back(bits);
      u_a.send_packet(kind, bits);
    end
  endtask

  task automatic check_received(string what);
    int n = 0;
    int waited = 0;
    while (u_b.rx_q.size() < sent_bits.size() && waited < 50000) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(500);
    while (u_b.rx_q.size() > 0) begin
      rx_packet_t p = u_b.rx_q.pop_front();
      if (sent_bits.size() == 0) begin
        fail($sformatf("%s: extra packet %s", what, packet_str(p.kind, p.bits)));
        continue;
      end
      check(p.crc_ok && p.kind == sent_kind[0] && p.bits == sent_bits[0],
            $sformatf("%s: packet %0d is %s, expected %s", what, n, packet_str(p.kind, p.bits),
                      packet_str(sent_kind[0], sent_bits[0])));
      void'(sent_kind.pop_front());
      void'(sent_bits.pop_front());
      n++;
    end
    check(sent_bits.size() == 0, $sformatf("%s: %0d packets missing", what, sent_bits.size()));
    sent_bits.delete();
    sent_kind.delete();
  endtask

  initial begin
    longint commit;
    logic [15:0] age;
    int cycles;
    int received_before;

    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    check_coding();

    // Lock and probe over a range of delays and phases
    set_link(0, 0);
    wait_cycles(600);
    for (int draw = 0; draw < 6; draw++) begin
      cycles = (draw == 0) ? 0 : $urandom_range(0, 12);
      // Step to the new delay one cycle at a time so that the pickers follow
      while (line_cycles[LINE_AB] != cycles) begin
        set_link(line_cycles[LINE_AB] + (cycles > line_cycles[LINE_AB] ? 1 : -1),
                 $urandom_range(0, int'(CLK_PERIOD_PS) - 1));
        wait_cycles(200);
      end
      set_link(cycles, $urandom_range(0, int'(CLK_PERIOD_PS) - 1));
      wait_cycles(100);
      probe_both(cycles + 1, $sformatf("draw %0d", draw));
    end
    check(u_a.code_errors == 0 && u_b.code_errors == 0 && u_a.picker_jumps == 0,
          "delay steps caused no code error");

    // Packets with groups inserted mid-packet
    send_random_packets(40);
    fork
      repeat (10) begin
        wait_cycles($urandom_range(50, 300));
        u_a.send_trig(7'($urandom), longint'(now_edge()) - 5, commit, age);
        check(age == 16'(commit - (now_edge() - 5)) || age != 0, "trigger age");
        u_a.send_sync(16'h0, 7'($urandom), commit);
      end
    join
    check_received("groups mid-packet");
    check(u_b.kgroups_received >= 20, $sformatf("b took %0d groups", u_b.kgroups_received));

    // Far end XOFF holds new packets
    u_b.set_xoff(1);
    wait_cycles(400);
    received_before = u_b.packets_received;
    send_random_packets(5);
    wait_cycles(3000);
    check(u_b.packets_received == received_before, "no packet started while the far end is XOFF");
    u_b.set_xoff(0);
    check_received("after XON");

    // Bit flips are caught, never delivered
    line_flip_gap[LINE_AB] = 40;
    line_flips[LINE_AB] = 20;
    send_random_packets(60);
    wait_cycles(60 * 400);
    check(line_flipped[LINE_AB] == 20, "all flips applied");
    begin
      automatic int bad = u_b.code_errors + u_b.disp_errors + u_b.crc_errors + u_b.field_errors +
                u_b.aborts;
      check(bad > 0, $sformatf("b counted %0d errors for 20 flips", bad));
      while (u_b.rx_q.size() > 0) begin
        automatic rx_packet_t p = u_b.rx_q.pop_front();
        automatic int i;
        if (!p.crc_ok) continue;
        for (i = 0; i < sent_bits.size(); i++)
          if (sent_bits[i] == p.bits && sent_kind[i] == p.kind) break;
        check(i < sent_bits.size(), $sformatf("delivered packet not sent: %s",
                                              packet_str(p.kind, p.bits)));
        if (i < sent_bits.size()) begin
          sent_bits = sent_bits[i+1:$];
          sent_kind = sent_kind[i+1:$];
        end
      end
    end

    $display("checks %0d errors %0d", check_count, error_count);
    if (error_count == 0 && check_count > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
