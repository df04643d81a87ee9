// Transmitter monitor: decodes link_tx with the reference codec and checks
// every character against the transmit priority, the handshakes and the
// field contents predicted at its boundary
module nbk_link_txmon #(
    parameter string NAME = "tx"
) (
    input  logic        clk,
    input  longint      cycle,
    input  logic [15:0] res_time,
    input  logic        rst,
    input  logic        link_tx,
    input  logic [ 1:0] port_mode,
    input  logic        s_pkt_valid,
    input  logic        s_pkt_ready,
    input  logic [63:0] s_pkt_data,
    input  logic [ 1:0] s_pkt_kind,
    input  logic        far_xoff,
    input  logic        local_xoff,
    input  logic        local_resend,
    input  logic        s_sync_valid,
    input  logic        s_sync_ready,
    input  logic [15:0] s_sync_age,
    input  logic [15:0] s_sync_arrival,
    input  logic [ 6:0] s_sync_id,
    input  logic        s_trig_valid,
    input  logic        s_trig_ready,
    input  logic [15:0] s_trig_age,
    input  logic [15:0] s_trig_arrival,
    input  logic [ 6:0] s_trig_id,
    input  logic        s_reply_valid,
    input  logic        s_reply_ready,
    input  logic [15:0] s_reply_arrival,
    input  logic [ 6:0] s_reply_drift,
    input  logic        s_probe_valid,
    input  logic        s_probe_ready,
    input  logic        s_probe_all_valid,
    input  logic        s_probe_all_ready,
    input  logic        probe_commit_valid,
    input  logic [15:0] probe_commit_time,
    input  logic        pkt_sent_event,
    input  logic        kchar_sent_event,
    input  logic        xoff_wait,
    output logic [ 1:0] grid_phase,
    output logic        grid_valid
);

  import nbk_link_codec_pkg::*;
  `include "nbk_defs.vh"
  `include "nbk_tb.svh"

  localparam int HISTORY = 8;

  typedef struct {
    bit [63:0] data;
    bit [1:0] kind;
    longint accepted;
  } packet_t;

  typedef struct {
    bit k;
    bit [7:0] value;
  } char_t;

  typedef struct {
    longint commit;
    bit [15:0] commit_res;
    bit k;
    bit [7:0] value;
    bit [1:0] mode;
  } sent_t;

  // Input history by cycle
  bit local_hist[HISTORY];
  bit far_hist[HISTORY];
  bit sync_hist[HISTORY];
  bit trig_hist[HISTORY];
  bit reply_hist[HISTORY];
  bit probe_hist[HISTORY];
  bit probe_all_hist[HISTORY];
  bit [15:0] res_hist[HISTORY];

  // Grid and character assembly
  bit rst_last = 1;
  bit in_reset = 1;
  longint release_edge = -1;
  longint first_commit = -1;
  bit [15:0] first_commit_res;
  bit [1:0] grid_res_phase;  // residence counter at a commit edge, modulo 4
  bit first_late_reported;
  bit [9:0] char_bits;
  bit cell_value;
  bit tx_rd;
  longint char_count;

  // Transmit model
  packet_t packet_q[$];
  bit packet_active;
  int packet_left;
  bit [63:0] packet_data;
  int fields_left;
  bit [7:0] group_k;
  bit [7:0] group_field[4];
  bit [6:0] group_id;
  bit fc_sent;
  int since_fc;
  longint last_fc_decision;
  longint last_resend;
  int handshake_kind;  // K byte taken in the decision cycle, 0 for none

  // Port modes: the mode in effect, characters sent in it, PRBS state
  bit [1:0] mode_now;
  int mode_chars;
  bit prbs_started;
  bit [6:0] prbs_state;
  int drop_wait;
  bit refresh_after_test;
  sent_t loop_sent[$];
  int stat_prbs_chars;

  // Prediction of the character at the next boundary
  event predicted;
  longint pred_commit;
  bit pred_ok;
  char_t pred_late, pred_early;
  bit [1:0] pred_mode;
  bit [9:0] pred_code;
  bit pred_rd;
  bit [9:0] last_code;
  longint pred_decision;
  bit [15:0] pred_res;
  bit pred_far;
  bit [15:0] pred_age;
  bit [15:0] pred_arrival;
  bit [6:0] pred_id;

  // Event pulses waiting for their character
  longint probe_pulse_q[$];
  bit [15:0] probe_time_q[$];
  longint sent_pulse_q[$];
  longint kchar_pulse_q[$];

  // Statistics since the last mark
  int stat_chars, stat_fc, stat_idle, stat_sop, stat_kgroups, stat_data, stat_mid_packet;
  longint sop_commits[$];
  sent_t sent_log[$];
  int kinds_sent[bit [7:0]];

  function automatic bit [15:0] saturating_add(bit [15:0] age, bit [15:0] residence);
    bit [16:0] sum = {1'b0, age} + {1'b0, residence};
    return sum[16] ? NBK_AGE_MAX : sum[15:0];
  endfunction

  function automatic bit in_history(bit hist[HISTORY], longint at_cycle);
    return hist[at_cycle%HISTORY];
  endfunction

  function automatic char_t predict(longint decision, bit late);
    char_t result;
    bit local_state = late ? local_hist[decision%HISTORY] : local_hist[(decision-2)%HISTORY];
    bit far_state = late ? far_hist[decision%HISTORY] : far_hist[(decision-1)%HISTORY];
    longint resend_limit = late ? decision : decision - 2;
    bit resend = last_resend > last_fc_decision && last_resend <= resend_limit;
    bit available = packet_q.size() > 0 &&
        packet_q[0].accepted <= (late ? decision : decision - 1);
    bit fc_due = local_state != fc_sent || resend || since_fc >= NBK_FC_REFRESH_CHARS - 1;
    bit sync_seen = late ? sync_hist[decision%HISTORY] : sync_hist[(decision-1)%HISTORY] &&
                    sync_hist[decision%HISTORY];
    bit trig_seen = late ? trig_hist[decision%HISTORY] : trig_hist[(decision-1)%HISTORY] &&
                    trig_hist[decision%HISTORY];
    bit reply_seen = late ? reply_hist[decision%HISTORY] : reply_hist[(decision-1)%HISTORY] &&
                     reply_hist[decision%HISTORY];
    bit probe_seen = late ? probe_hist[decision%HISTORY] : probe_hist[(decision-1)%HISTORY] &&
                     probe_hist[decision%HISTORY];
    bit probe_all_seen = late ? probe_all_hist[decision%HISTORY] :
        probe_all_hist[(decision-1)%HISTORY] && probe_all_hist[decision%HISTORY];
    result.k = 1;
    if (fields_left > 0) begin
      result.k = 0;
      case (NBK_FIELD_CHARS - fields_left)
        0: result.value = group_field[0];
        1: result.value = group_field[1];
        2: result.value = {local_state, group_id};
        default: result.value = group_field[3];
      endcase
    end else if (sync_seen) result.value = NBK_K_SYNC;
    else if (trig_seen) result.value = NBK_K_TRIG;
    else if (fc_due) result.value = local_state ? NBK_K_XOFF : NBK_K_XON;
    else if (reply_seen) result.value = NBK_K_PROBE_REPLY;
    else if (probe_seen) result.value = NBK_K_PROBE;
    else if (probe_all_seen) result.value = NBK_K_PROBE_ALL;
    else if (packet_active) begin
      result.k = 0;
      result.value = packet_data[63:56];
    end else if (available && !far_state) result.value = sop_code(packet_q[0].kind);
    else result.value = NBK_K_IDLE;
    return result;
  endfunction

  // A character has left: compare it with its prediction and move the model on
  task automatic take_char(bit [9:0] code);
    decode_t result;
    longint commit = pred_commit;
    longint decision = commit - 1;
    bit [15:0] commit_res = pred_res;
    string what;
    sent_t sent;

    result = decode(code, tx_rd);
    `NBK_CHECK(!result.code_err && !result.disp_err, $sformatf(
               "%s sends code %b at edge %0d with running disparity %0d", NAME, code, commit, tx_rd));
    tx_rd = result.rd_out;
    last_code = code;
    what = char_name(result.k, result.byte_value);
    char_count++;
    sent.commit = commit;
    sent.commit_res = commit_res;
    sent.k = result.k;
    sent.value = result.byte_value;
    sent.mode = pred_mode;
    sent_log.push_back(sent);
    if (sent_log.size() > 512) void'(sent_log.pop_front());

    if (pred_mode != NBK_PORT_MODE_NORMAL) begin
      take_test_char(result, sent);
      return;
    end

    // A test mode passes many characters without XON or XOFF, so a refresh
    // is due at once after it. A missing one is reported once and then
    // followed, so that the rest of the stream is still checked.
    if (refresh_after_test && pred_late.k && pred_late.value inside {NBK_K_XON, NBK_K_XOFF} &&
        !(result.k && result.byte_value inside {NBK_K_XON, NBK_K_XOFF})) begin
      `NBK_ERROR($sformatf(
                 "%s sends %s at edge %0d, first character after a test mode; %0d characters passed without XON or XOFF, so %s is due",
                 NAME, what, commit, since_fc, char_name(1, pred_late.value)));
      refresh_after_test = 0;
      since_fc = 0;
      pred_late.k = result.k;
      pred_late.value = result.byte_value;
    end
    if (result.k && result.byte_value inside {NBK_K_XON, NBK_K_XOFF}) refresh_after_test = 0;

    `NBK_CHECK((result.k == pred_late.k && result.byte_value == pred_late.value) ||
               (result.k == pred_early.k && result.byte_value == pred_early.value), $sformatf(
               "%s sends %s at edge %0d, the priority gives %s (or %s with older inputs)", NAME, what,
               commit, char_name(pred_late.k, pred_late.value), char_name(
               pred_early.k, pred_early.value)));

    // Handshakes of the decision cycle
    if (result.k && (result.byte_value == NBK_K_SYNC || result.byte_value == NBK_K_TRIG ||
                     result.byte_value == NBK_K_PROBE_REPLY || result.byte_value == NBK_K_PROBE ||
                     result.byte_value == NBK_K_PROBE_ALL) && fields_left == 0) begin
      `NBK_CHECK(handshake_kind == int'(result.byte_value), $sformatf(
                 "%s sends %s at edge %0d without its ready in the cycle before", NAME, what, commit));
    end else begin
      `NBK_CHECK(handshake_kind == 0, $sformatf(
                 "%s gives ready for %s in cycle %0d but sends %s", NAME, char_name(
                 1, 8'(handshake_kind)), decision, what));
    end

    if (fields_left > 0) begin
      if (fields_left == 2) begin
        group_field[2] = result.byte_value;
        group_field[3] = field_crc(group_k, group_field[0], group_field[1], group_field[2]);
      end
      fields_left--;
      since_fc++;
      stat_chars++;
      return;
    end

    stat_chars++;
    if (result.k && packet_active && result.byte_value != NBK_K_XON &&
        result.byte_value != NBK_K_XOFF) stat_mid_packet++;
    if (result.k) begin
      case (result.byte_value)
        NBK_K_SYNC, NBK_K_TRIG, NBK_K_PROBE_REPLY: begin
          group_k = result.byte_value;
          fields_left = NBK_FIELD_CHARS;
          if (result.byte_value == NBK_K_PROBE_REPLY) begin
            {group_field[1], group_field[0]} = commit_res - pred_arrival;
            group_id = pred_id;
          end else begin
            {group_field[1], group_field[0]} = saturating_add(pred_age, commit_res - pred_arrival);
            group_id = pred_id;
          end
          stat_kgroups++;
        end
        NBK_K_XON, NBK_K_XOFF: begin
          fc_sent = result.byte_value == NBK_K_XOFF;
          last_fc_decision = decision;
          stat_fc++;
        end
        NBK_K_PROBE: begin
          stat_kgroups++;
          if (probe_pulse_q.size() == 0) begin
            `NBK_ERROR($sformatf("%s PROBE at edge %0d without probe_commit_valid", NAME, commit));
          end else begin
            `NBK_CHECK_EQ(probe_pulse_q.pop_front(), commit, {NAME, " probe_commit_valid cycle"});
            `NBK_CHECK_EQ(probe_time_q.pop_front(), commit_res, {NAME, " probe_commit_time"});
          end
        end
        NBK_K_PROBE_ALL: stat_kgroups++;
        NBK_K_SOP_CTRL, NBK_K_SOP_HIT, NBK_K_SOP_TAG: begin
          `NBK_CHECK(!pred_far, $sformatf(
                     "%s starts a packet at edge %0d while far_xoff is set", NAME, commit));
          if (packet_q.size() == 0) begin
            `NBK_ERROR($sformatf("%s sends %s at edge %0d with no packet taken", NAME, what, commit));
          end else begin
            packet_t head = packet_q.pop_front();
            `NBK_CHECK_EQ(result.byte_value, sop_code(head.kind), {NAME, " start-of-packet code"});
            packet_active = 1;
            packet_left = NBK_CHARS_PER_PACKET - 1;
            packet_data = head.data;
          end
          stat_sop++;
          sop_commits.push_back(commit);
        end
        NBK_K_IDLE: stat_idle++;
        default: ;
      endcase
      check_kchar_pulse(result, commit);
      if (!kinds_sent.exists(result.byte_value)) kinds_sent[result.byte_value] = 0;
      kinds_sent[result.byte_value]++;
    end else if (packet_active) begin
      packet_data = {packet_data[55:0], 8'h00};
      packet_left--;
      stat_data++;
      if (packet_left == 0) begin
        packet_active = 0;
        if (sent_pulse_q.size() == 0) begin
          `NBK_ERROR($sformatf("%s packet ending at edge %0d without pkt_sent_event", NAME, commit));
        end else begin
          longint pulse = sent_pulse_q.pop_front();
          `NBK_CHECK(pulse == commit || pulse == commit - 1, $sformatf(
                     "%s pkt_sent_event in cycle %0d for a last character committed at edge %0d",
                     NAME, pulse, commit));
        end
      end
    end
    if (!(result.k && (result.byte_value == NBK_K_XON || result.byte_value == NBK_K_XOFF)))
      since_fc++;
    else since_fc = 0;
  endtask

  task automatic check_kchar_pulse(decode_t result, longint commit);
    string what = char_name(result.k, result.byte_value);
    if (!result.k || result.byte_value == NBK_K_IDLE || result.byte_value == NBK_K_SOP_CTRL ||
        result.byte_value == NBK_K_SOP_HIT || result.byte_value == NBK_K_SOP_TAG) return;
    if (kchar_pulse_q.size() == 0) begin
      `NBK_ERROR($sformatf("%s %s at edge %0d without kchar_sent_event", NAME, what, commit));
    end else begin
      longint pulse = kchar_pulse_q.pop_front();
      `NBK_CHECK(pulse == commit || pulse == commit - 1, $sformatf(
                 "%s kchar_sent_event in cycle %0d for %s committed at edge %0d", NAME, pulse, what,
                 commit));
    end
  endtask

  // Loopback and PRBS characters
  task automatic take_test_char(decode_t result, sent_t sent);
    string what = char_name(result.k, result.byte_value);
    if (pred_mode == NBK_PORT_MODE_PRBS) begin
      if (mode_chars % 16 == 0) begin
        `NBK_CHECK(result.k && result.byte_value == NBK_K_IDLE, $sformatf(
                   "%s sends %s at edge %0d as PRBS character %0d, expected IDLE", NAME, what,
                   sent.commit, mode_chars));
      end else if (result.k) begin
        `NBK_ERROR($sformatf("%s sends %s at edge %0d as PRBS character %0d", NAME, what,
                             sent.commit, mode_chars));
      end else if (!prbs_started) begin
        // The start state 7F holds the seven bits before the first
        bit [6:0] state = 7'h7F;
        bit [7:0] after_state = prbs_char_after(state);
        `NBK_CHECK(result.byte_value == after_state, $sformatf(
                   "%s first PRBS character %02h at edge %0d, expected %02h from state 7F",
                   NAME, result.byte_value, sent.commit, after_state));
        prbs_started = 1;
        prbs_state = result.byte_value[6:0];
        stat_prbs_chars++;
      end else begin
        bit [7:0] wanted = prbs_char_after(prbs_state);
        `NBK_CHECK(result.byte_value == wanted, $sformatf(
                   "%s PRBS character %0d is %02h at edge %0d, the sequence gives %02h", NAME,
                   mode_chars, result.byte_value, sent.commit, wanted));
        prbs_state = result.byte_value[6:0];
        stat_prbs_chars++;
      end
      mode_chars++;
    end else begin
      loop_sent.push_back(sent);
    end
    check_kchar_pulse(result, sent.commit);

    // Characters of a test mode count toward the flow-control refresh
    since_fc++;
  endtask

  function automatic void reset_model();
    packet_q.delete();
    packet_active = 0;
    fields_left = 0;
    fc_sent = 0;
    since_fc = 0;
    last_fc_decision = -1;
    last_resend = -10;
    handshake_kind = 0;
    mode_now = NBK_PORT_MODE_NORMAL;
    mode_chars = 0;
    prbs_started = 0;
    drop_wait = 0;
    refresh_after_test = 0;
    probe_pulse_q.delete();
    probe_time_q.delete();
    sent_pulse_q.delete();
    kchar_pulse_q.delete();
    tx_rd = 0;
  endfunction

  always @(posedge clk) monitor_cycle();

  task automatic monitor_cycle();
    longint now_cycle = cycle;
    longint offset;
    int taken;

    local_hist[now_cycle%HISTORY] = local_xoff;
    far_hist[now_cycle%HISTORY] = far_xoff;
    sync_hist[now_cycle%HISTORY] = s_sync_valid;
    trig_hist[now_cycle%HISTORY] = s_trig_valid;
    reply_hist[now_cycle%HISTORY] = s_reply_valid;
    probe_hist[now_cycle%HISTORY] = s_probe_valid;
    probe_all_hist[now_cycle%HISTORY] = s_probe_all_valid;
    res_hist[now_cycle%HISTORY] = res_time;

    // Reset: link_tx is 0 from the first edge that sees rst
    if (now_cycle == 0) begin
      rst_last = rst;
      return;
    end
    if (rst_last) begin
      `NBK_CHECK(link_tx === 1'b0, $sformatf("%s link_tx is 1 during reset (cycle %0d)", NAME,
                                             now_cycle));
    end
    if (rst && rst_last) begin
      `NBK_CHECK(!s_pkt_ready, $sformatf("%s s_pkt_ready during reset", NAME));
      `NBK_CHECK((!s_sync_valid || s_sync_ready) && (!s_trig_valid || s_trig_ready) &&
                 (!s_reply_valid || s_reply_ready) && (!s_probe_valid || s_probe_ready) &&
                 (!s_probe_all_valid || s_probe_all_ready), $sformatf(
                 "%s K-group request not taken during reset", NAME));
      `NBK_CHECK(!probe_commit_valid && !pkt_sent_event && !kchar_sent_event, $sformatf(
                 "%s status pulse during reset", NAME));
    end
    if (rst) begin
      in_reset = 1;
      rst_last = 1;
      return;
    end
    if (rst_last) begin
      // The first character is found from its first 1. Its edge sets the bit
      // grid after the first reset, and every later one must keep it.
      release_edge = now_cycle + 1;
      first_commit = -1;
      first_late_reported = 0;
      in_reset = 0;
      reset_model();
    end
    rst_last = 0;

    // Packets taken
    if (s_pkt_valid && s_pkt_ready) begin
      packet_t item;
      item.data = s_pkt_data;
      item.kind = s_pkt_kind;
      item.accepted = now_cycle;
      packet_q.push_back(item);
      `NBK_CHECK(packet_q.size() <= 2, $sformatf("%s takes a third packet", NAME));
    end
    if (local_resend) last_resend = now_cycle;
    if (probe_commit_valid) begin
      probe_pulse_q.push_back(now_cycle);
      probe_time_q.push_back(probe_commit_time);
    end
    if (pkt_sent_event) sent_pulse_q.push_back(now_cycle);
    if (kchar_sent_event) kchar_pulse_q.push_back(now_cycle);
    if (probe_pulse_q.size() > 0 && probe_pulse_q[0] + 45 < now_cycle) begin
      `NBK_ERROR($sformatf("%s probe_commit_valid in cycle %0d without a PROBE", NAME,
                           probe_pulse_q[0]));
      void'(probe_pulse_q.pop_front());
      void'(probe_time_q.pop_front());
    end
    if (sent_pulse_q.size() > 0 && sent_pulse_q[0] + 45 < now_cycle) begin
      `NBK_ERROR($sformatf("%s pkt_sent_event in cycle %0d without a packet end", NAME,
                           sent_pulse_q[0]));
      void'(sent_pulse_q.pop_front());
    end
    if (kchar_pulse_q.size() > 0 && kchar_pulse_q[0] + 45 < now_cycle) begin
      `NBK_ERROR($sformatf("%s kchar_sent_event in cycle %0d without a K-character", NAME,
                           kchar_pulse_q[0]));
      void'(kchar_pulse_q.pop_front());
    end

    // First character after reset: an IDLE of negative disparity, 0011111010,
    // so link_tx rises at its third bit
    if (first_commit < 0 && link_tx === 1'b1) begin
      first_commit = now_cycle - 2 * NBK_CLOCKS_PER_BIT;
      first_commit_res = res_time - 16'(2 * NBK_CLOCKS_PER_BIT);
      if (!grid_valid) begin
        grid_phase = 2'(first_commit);
        grid_res_phase = 2'(first_commit_res);
        grid_valid = 1;
      end
      `NBK_CHECK(2'(now_cycle) == grid_phase, $sformatf(
                 "%s first character after the reset released at edge %0d starts at edge %0d, off the bit grid (phase %0d)",
                 NAME, release_edge, first_commit, grid_phase));
      `NBK_CHECK(first_commit >= release_edge, $sformatf(
                 "%s link_tx rises in cycle %0d, too early for an IDLE after the release at edge %0d",
                 NAME, now_cycle, release_edge));
      char_bits = 0;
      cell_value = 0;
      pred_commit = first_commit;
      pred_decision = first_commit - 1;
      pred_res = res_time - 16'(2 * NBK_CLOCKS_PER_BIT);
      pred_late.k = 1;
      pred_late.value = NBK_K_IDLE;
      pred_early = pred_late;
      pred_ok = 0;
      pred_rd = 0;
      pred_mode = NBK_PORT_MODE_NORMAL;
      handshake_kind = 0;
    end
    if (first_commit < 0) begin
      if (!first_late_reported && now_cycle > release_edge + NBK_CLOCKS_PER_CHAR + 8) begin
        `NBK_ERROR($sformatf("%s sends no IDLE within a character of the release at edge %0d", NAME,
                             release_edge));
        first_late_reported = 1;
      end
      if ((s_sync_valid && s_sync_ready) || (s_trig_valid && s_trig_ready) ||
          (s_reply_valid && s_reply_ready) || (s_probe_valid && s_probe_ready) ||
          (s_probe_all_valid && s_probe_all_ready) || (s_pkt_valid && s_pkt_ready)) begin
        `NBK_ERROR($sformatf("%s takes a request in cycle %0d, before its first character", NAME,
                             now_cycle));
      end
      return;
    end

    // Serializer: link_tx changes only on the bit grid
    offset = now_cycle - first_commit;
    if (offset >= 0) begin
      if (offset % NBK_CLOCKS_PER_BIT == 0) begin
        cell_value = link_tx;
        char_bits = {char_bits[8:0], link_tx};
      end else begin
        `NBK_CHECK(link_tx === cell_value, $sformatf("%s link_tx changes off the bit grid in cycle %0d",
                                                     NAME, now_cycle));
      end
      if (offset % NBK_CLOCKS_PER_CHAR == NBK_CLOCKS_PER_CHAR - 1) take_char(char_bits);
    end

    // Ready pulses only in a decision cycle
    taken = 0;
    if (s_sync_valid && s_sync_ready) taken = NBK_K_SYNC;
    if (s_trig_valid && s_trig_ready) taken = taken != 0 ? -1 : NBK_K_TRIG;
    if (s_reply_valid && s_reply_ready) taken = taken != 0 ? -1 : NBK_K_PROBE_REPLY;
    if (s_probe_valid && s_probe_ready) taken = taken != 0 ? -1 : NBK_K_PROBE;
    if (s_probe_all_valid && s_probe_all_ready) taken = taken != 0 ? -1 : NBK_K_PROBE_ALL;
    `NBK_CHECK(taken >= 0 || mode_now != NBK_PORT_MODE_NORMAL || port_mode != NBK_PORT_MODE_NORMAL,
               $sformatf("%s two K-group requests taken in cycle %0d", NAME, now_cycle));

    // In a test mode K-group requests are dropped and packets wait
    if (mode_now != NBK_PORT_MODE_NORMAL && port_mode != NBK_PORT_MODE_NORMAL) begin
      `NBK_CHECK(!(s_pkt_valid && s_pkt_ready), $sformatf("%s takes a packet in test mode (cycle %0d)",
                                                          NAME, now_cycle));
      if ((s_sync_valid && !s_sync_ready) || (s_trig_valid && !s_trig_ready) ||
          (s_reply_valid && !s_reply_ready) || (s_probe_valid && !s_probe_ready) ||
          (s_probe_all_valid && !s_probe_all_ready)) begin
        drop_wait++;
        if (drop_wait == NBK_CLOCKS_PER_CHAR + 2) begin
          `NBK_ERROR($sformatf("%s holds a K-group request in test mode for %0d cycles (cycle %0d)",
                               NAME, drop_wait, now_cycle));
        end
      end else drop_wait = 0;
    end else drop_wait = 0;
    if (taken != 0 && (offset + 1) % NBK_CLOCKS_PER_CHAR != 0 && mode_now == NBK_PORT_MODE_NORMAL &&
        port_mode == NBK_PORT_MODE_NORMAL) begin
      `NBK_ERROR($sformatf("%s K-group ready in cycle %0d, which is no decision cycle", NAME,
                           now_cycle));
    end

    // Decision cycle: predict the next character
    if ((offset + 1) % NBK_CLOCKS_PER_CHAR == 0) begin
      handshake_kind = taken;
      pred_commit = now_cycle + 1;
      pred_decision = now_cycle;
      pred_res = res_time + 16'd1;
      pred_far = far_xoff;
      if (s_sync_valid && s_sync_ready) begin
        pred_age = s_sync_age;
        pred_arrival = s_sync_arrival;
        pred_id = s_sync_id;
      end else if (s_trig_valid && s_trig_ready) begin
        pred_age = s_trig_age;
        pred_arrival = s_trig_arrival;
        pred_id = s_trig_id;
      end else if (s_reply_valid && s_reply_ready) begin
        pred_arrival = s_reply_arrival;
        pred_id = s_reply_drift;
      end
      // A mode change takes effect at the first boundary outside a packet or group
      if (port_mode != mode_now && !packet_active && fields_left == 0) begin
        if (port_mode == NBK_PORT_MODE_NORMAL) refresh_after_test = 1;
        mode_now = port_mode;
        mode_chars = 0;
        prbs_started = 0;
      end
      pred_mode = mode_now;
      pred_rd = tx_rd;
      if (mode_now == NBK_PORT_MODE_NORMAL) begin
        pred_late = predict(now_cycle, 1);
        pred_early = predict(now_cycle, 0);
        pred_ok = pred_late == pred_early;
      end else begin
        handshake_kind = 0;
        pred_late.k = 1;
        pred_late.value = NBK_K_IDLE;
        pred_ok = 0;
        if (mode_now == NBK_PORT_MODE_PRBS && mode_chars % 16 != 0 && prbs_started) begin
          bit [6:0] state = prbs_state;
          pred_late.k = 0;
          pred_late.value = prbs_char_after(state);
          pred_ok = 1;
        end else if (mode_now == NBK_PORT_MODE_PRBS && mode_chars % 16 == 0) begin
          pred_ok = 1;
        end
        pred_early = pred_late;
      end
      if (pred_ok) begin
        bit rd_next;
        pred_code = encode(pred_late.k, pred_late.value, tx_rd, rd_next);
      end
      -> predicted;
    end

    // xoff_wait in the middle of a character, inputs steady
    if (offset >= 0 && offset % NBK_CLOCKS_PER_CHAR == 20 && pred_ok &&
        mode_now == NBK_PORT_MODE_NORMAL && port_mode == NBK_PORT_MODE_NORMAL &&
        far_hist[now_cycle%HISTORY] == far_hist[(now_cycle-3)%HISTORY] &&
        far_hist[now_cycle%HISTORY] == far_hist[(now_cycle-1)%HISTORY] &&
        far_hist[now_cycle%HISTORY] == far_hist[(now_cycle-2)%HISTORY] &&
        (packet_q.size() == 0 || packet_q[0].accepted < now_cycle - 3) &&
        !(s_pkt_valid && s_pkt_ready)) begin
      automatic bit on_line = packet_active || (pred_late.k && (pred_late.value == NBK_K_SOP_CTRL ||
          pred_late.value == NBK_K_SOP_HIT || pred_late.value == NBK_K_SOP_TAG));
      // The transmitter takes a packet only as it starts it, so a packet waits
      // while it is offered and not taken
      automatic bit held = s_pkt_valid;
      `NBK_CHECK(xoff_wait === (held && far_xoff && !on_line), $sformatf(
                 "%s xoff_wait %0d in cycle %0d: %0d packets held, far_xoff %0d, packet on the line %0d (%0d characters left), next %s",
                 NAME, xoff_wait, now_cycle, packet_q.size(), far_xoff, on_line, packet_left, char_name(
                 pred_late.k, pred_late.value)));
    end
  endtask

  initial begin
    grid_valid = 0;
    grid_phase = 0;
    char_count = 0;
    reset_model();
  end

  task automatic mark_stats();
    stat_chars = 0;
    stat_fc = 0;
    stat_idle = 0;
    stat_sop = 0;
    stat_kgroups = 0;
    stat_data = 0;
    stat_mid_packet = 0;
    sop_commits.delete();
    kinds_sent.delete();
  endtask

endmodule
