// Character generator for streams the transmitter never sends: cut
// packets, placed code and disparity errors, exact comma counts
module nbk_link_gen #(
    parameter string NAME = "gen"
) (
    input  logic   clk,
    input  longint cycle,
    output logic   line_bit
);

  import nbk_link_codec_pkg::*;
  `include "nbk_defs.vh"
  `include "nbk_tb.svh"

  typedef struct {
    bit k;
    bit [7:0] value;
    int flip_class;  // -1 for none
    bit any_value;  // a data character whose value may be changed
    bit carry;  // a flip that does not fit moves on to the next character
  } gen_char_t;

  gen_char_t char_q[$];
  bit running = 0;
  longint start_cycle;
  bit rd = 0;
  bit [9:0] shift;
  bit [9:0] previous = 10'b0101010101;
  int sent_chars = 0;
  bit filler_k = 1;
  bit [7:0] filler_value = NBK_K_IDLE;

  task automatic start(longint first_commit);
    start_cycle = first_commit;
    running = 1;
  endtask

  task automatic stop();
    running = 0;
  endtask

  task automatic send(bit k, bit [7:0] value, int flip_class = -1, bit any_value = 0,
                      bit carry = 0);
    gen_char_t item;
    item.k = k;
    item.value = value;
    item.flip_class = flip_class;
    item.any_value = any_value;
    item.carry = carry;
    char_q.push_back(item);
  endtask

  function automatic bit idle();
    return char_q.size() == 0;
  endfunction

  always @(posedge clk) begin
    automatic longint offset = cycle + 1 - start_cycle;
    if (!running || offset < 0) begin
      line_bit <= 1'b0;
    end else begin
      if (offset % NBK_CLOCKS_PER_CHAR == 0) begin
        gen_char_t item;
        bit rd_next;
        bit [9:0] code;
        int position;
        item.k = filler_k;
        item.value = filler_value;
        item.flip_class = -1;
        item.any_value = 0;
        item.carry = 0;
        if (char_q.size() > 0) item = char_q.pop_front();

        // A data character of free value is redrawn until it fits
        for (int attempt = 0; attempt < 64; attempt++) begin
          code = encode(item.k, item.value, rd, rd_next);
          position = 0;
          if (item.flip_class >= 0) begin
            position = pick_flip(previous, code, rd, item.flip_class, sent_chars % 4);
            if (position >= 0) code = code ^ (10'h200 >> position);
          end
          if (position >= 0 && !makes_false_comma(previous, code)) break;

          // A fixed character whose flip does not fit hands the flip to the next one
          if (!item.any_value && item.carry && char_q.size() > 0 && char_q[0].flip_class < 0) begin
            char_q[0].flip_class = item.flip_class;
            code = encode(item.k, item.value, rd, rd_next);
            break;
          end
          if (!item.any_value) begin
            `NBK_ERROR($sformatf("%s: %s cannot be sent here (flip class %0d)", NAME, char_name(
                       item.k, item.value), item.flip_class));
            break;
          end
          item.value = 8'($urandom);
        end
        rd = rd_after(code, rd);
        previous = code;
        shift = code;
        sent_chars++;
      end
      if (offset % NBK_CLOCKS_PER_BIT == 0) begin
        line_bit <= shift[9];
        shift = {shift[8:0], 1'b0};
      end
    end
  end

endmodule
