// One-hot grant of the oldest of N candidates, from a full pairwise compare:
// epoch age first, then a sync marker ahead of its epoch, then the wrap-aware
// stamp, and equal keys go to the lower index.
module nbk_merge_select (
    epoch,
    candidate_valid,
    candidate_epoch,
    candidate_first,
    candidate_stamp,
    grant
);

  parameter integer COUNT = 8;

  // Most shared constants go unused here
  // verilator lint_off UNUSEDPARAM
  `include "nbk_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire [NBK_EPOCH_W-1:0] epoch;
  input wire [COUNT-1:0] candidate_valid;
  input wire [COUNT*NBK_EPOCH_W-1:0] candidate_epoch;
  input wire [COUNT-1:0] candidate_first;
  input wire [COUNT*NBK_TIME_W-1:0] candidate_stamp;
  output wire [COUNT-1:0] grant;

  // a strictly older than b
  function automatic older;
    input [NBK_EPOCH_W-1:0] age_a;
    input first_a;
    input [NBK_TIME_W-1:0] stamp_a;
    input [NBK_EPOCH_W-1:0] age_b;
    input first_b;
    input [NBK_TIME_W-1:0] stamp_b;
    reg [NBK_TIME_W-1:0] difference;
    begin
      difference = stamp_a - stamp_b;
      if (age_a != age_b) begin
        older = (age_a > age_b);
      end else if (first_a != first_b) begin
        older = first_a;
      end else begin
        older = difference[NBK_TIME_W-1];
      end
    end
  endfunction

  // Epoch age relative to the current epoch, 0 for the current one
  wire [COUNT*NBK_EPOCH_W-1:0] candidate_age;

  genvar i;
  genvar j;

  generate
    for (i = 0; i < COUNT; i = i + 1) begin : g_age
      assign candidate_age[i*NBK_EPOCH_W+:NBK_EPOCH_W] =
          epoch - candidate_epoch[i*NBK_EPOCH_W+:NBK_EPOCH_W];
    end
  endgenerate

  // first_before[i*COUNT+j], for i < j: candidate i goes before candidate j
  wire [COUNT*COUNT-1:0] first_before;

  generate
    for (i = 0; i < COUNT; i = i + 1) begin : g_row
      for (j = 0; j < COUNT; j = j + 1) begin : g_column
        if (j > i) begin : g_pair
          assign first_before[i*COUNT+j] = !older(
              candidate_age[j*NBK_EPOCH_W+:NBK_EPOCH_W],
              candidate_first[j],
              candidate_stamp[j*NBK_TIME_W+:NBK_TIME_W],
              candidate_age[i*NBK_EPOCH_W+:NBK_EPOCH_W],
              candidate_first[i],
              candidate_stamp[i*NBK_TIME_W+:NBK_TIME_W]
          );
        end else begin : g_unused
          assign first_before[i*COUNT+j] = 1'b0;
        end
      end
    end
  endgenerate

  // Candidate i wins when it goes before every other valid candidate
  generate
    for (i = 0; i < COUNT; i = i + 1) begin : g_grant
      wire [COUNT-1:0] beats;
      for (j = 0; j < COUNT; j = j + 1) begin : g_beats
        if (j == i) begin : g_self
          assign beats[j] = 1'b1;
        end else if (j > i) begin : g_later
          assign beats[j] = !candidate_valid[j] || first_before[i*COUNT+j];
        end else begin : g_earlier
          assign beats[j] = !candidate_valid[j] || !first_before[j*COUNT+i];
        end
      end
      assign grant[i] = candidate_valid[i] && (&beats);
    end
  endgenerate

endmodule
