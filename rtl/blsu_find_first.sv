// Lowest set bits of a request vector, up to Count of them.
module blsu_find_first #(
    parameter  int unsigned Width  = 64,
    parameter  int unsigned Count  = 2,
    localparam int unsigned IndexW = $clog2(Width)
) (
    input  logic                         clk_i,     // assertions only
    input  logic                         rst_ni,    // assertions only
    input  logic [Width-1:0]             req_i,
    output logic [Count-1:0]             valid_o,
    output logic [Count-1:0][ Width-1:0] onehot_o,
    output logic [Count-1:0][IndexW-1:0] index_o
);

  `include "blsu_assert.svh"

  localparam int unsigned Levels = IndexW;

  logic [Count-1:0][Width-1:0] remaining;

  assign remaining[0] = req_i;

  // Each round takes the lowest bit left by the round before. The prefix OR is
  // built in log depth rather than as a ripple chain.
  for (genvar round = 0; round < Count; round++) begin : g_round
    logic [Levels:0][Width-1:0] prefix;
    logic [Width-1:0] below;

    assign prefix[0] = remaining[round];

    for (genvar level = 0; level < Levels; level++) begin : g_level
      assign prefix[level+1] = prefix[level] | (prefix[level] << (1 << level));
    end

    assign below = {prefix[Levels][Width-2:0], 1'b0};
    assign onehot_o[round] = remaining[round] & ~below;
    assign valid_o[round] = |remaining[round];

    if (round + 1 < Count) begin : g_next
      assign remaining[round+1] = remaining[round] & ~onehot_o[round];
    end

    // ENCODE
    always_comb begin
      index_o[round] = '0;
      for (int unsigned entry = 0; entry < Width; entry++) begin
        if (onehot_o[round][entry]) begin
          index_o[round] = index_o[round] | IndexW'(entry);
        end
      end
    end

    // ASSERTIONS
    `BLSU_ASSERT_ONEHOT0(OnehotGrant, onehot_o[round])
    `BLSU_ASSERT(ValidMatchesGrant, valid_o[round] == |onehot_o[round])
    `BLSU_ASSERT(GrantRequested, (onehot_o[round] & ~req_i) == '0)
  end

endmodule
