// Oldest requester by an age matrix.
module blsu_pick_oldest #(
    parameter  int unsigned Entries = 64,
    localparam int unsigned IndexW  = $clog2(Entries)
) (
    input  logic                            clk_i,     // assertions only
    input  logic                            rst_ni,    // assertions only
    input  logic [Entries-1:0]              req_i,
    input  logic [Entries-1:0][Entries-1:0] older_i,   // [i][j]: i older than j
    output logic                            valid_o,
    output logic [Entries-1:0]              onehot_o,
    output logic [ IndexW-1:0]              index_o
);

  `include "blsu_assert.svh"

  // An entry wins when no other requester is older than it. Row j of the matrix
  // marks the entries younger than j.
  logic [Entries-1:0] blocked;

  always_comb begin
    blocked = '0;
    for (int unsigned other = 0; other < Entries; other++) begin
      if (req_i[other]) begin
        blocked = blocked | older_i[other];
      end
    end
  end

  assign onehot_o = req_i & ~blocked;
  assign valid_o  = |onehot_o;

  // ENCODE
  always_comb begin
    index_o = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (onehot_o[entry]) begin
        index_o = index_o | IndexW'(entry);
      end
    end
  end

  // ASSERTIONS
  `BLSU_ASSERT_ONEHOT0(OnehotGrant, onehot_o)
  `BLSU_ASSERT(GrantWhenRequested, valid_o == |req_i)
endmodule
