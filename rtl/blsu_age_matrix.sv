// Allocation-order matrix with several in-order insertions per cycle.
module blsu_age_matrix #(
    parameter  int unsigned Entries = 64,
    parameter  int unsigned Inserts = 4,
    localparam int unsigned IndexW  = $clog2(Entries)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic [Inserts-1:0]              insert_valid_i,  // in allocation order
    input  logic [Inserts-1:0][ IndexW-1:0] insert_index_i,
    output logic [Entries-1:0][Entries-1:0] older_o          // [i][j]: i allocated before j
);

  `include "blsu_assert.svh"

  typedef logic [Entries-1:0] row_t;

  // Row i keeps only the columns j > i. The lower triangle is the inverse of the
  // upper one, so those bits are constant and drop out in synthesis.
  row_t [Entries-1:0] upper;
  row_t [Entries-1:0] older_d, older_q;

  always_comb begin
    for (int unsigned row = 0; row < Entries; row++) begin
      upper[row] = ~row_t'(0) << (row + 1);
    end
  end

  // INSERT DECODE
  row_t [Inserts-1:0] insert_onehot;
  row_t [Inserts-1:0] inserted_before;  // entry inserted at an earlier lane
  row_t inserted;

  for (genvar lane = 0; lane < Inserts; lane++) begin : g_decode
    always_comb begin
      insert_onehot[lane] = '0;
      if (insert_valid_i[lane]) begin
        insert_onehot[lane][insert_index_i[lane]] = 1'b1;
      end
    end

    if (lane == 0) begin : g_first
      assign inserted_before[lane] = '0;
    end else begin : g_later
      assign inserted_before[lane] = inserted_before[lane-1] | insert_onehot[lane-1];
    end
  end

  assign inserted = inserted_before[Inserts-1] | insert_onehot[Inserts-1];

  // ROW UPDATE
  // An entry not inserted becomes older than every inserted one. An inserted entry
  // is older only than the entries inserted at later lanes of the same cycle.
  always_comb begin
    for (int unsigned row = 0; row < Entries; row++) begin
      row_t inserted_later;
      inserted_later = '0;
      for (int unsigned lane = 1; lane < Inserts; lane++) begin
        if (inserted_before[lane][row]) begin
          inserted_later = inserted_later | insert_onehot[lane];
        end
      end
      if (inserted[row]) begin
        older_d[row] = inserted_later & upper[row];
      end else begin
        older_d[row] = (older_q[row] | inserted) & upper[row];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      older_q <= older_d;
    end
  end

  // FULL MATRIX
  for (genvar row = 0; row < Entries; row++) begin : g_row
    for (genvar column = 0; column < Entries; column++) begin : g_column
      if (row < column) begin : g_upper
        assign older_o[row][column] = older_q[row][column];
      end else if (row > column) begin : g_lower
        assign older_o[row][column] = ~older_q[column][row];
      end else begin : g_diagonal
        assign older_o[row][column] = 1'b0;
      end
    end
  end

  // ASSERTIONS
  for (genvar lane = 0; lane < Inserts; lane++) begin : g_assert_lane
    for (genvar other = lane + 1; other < Inserts; other++) begin : g_assert_other
      `BLSU_ASSERT(DistinctInserts,
                   !(insert_valid_i[lane] && insert_valid_i[other])
                   || (insert_index_i[lane] != insert_index_i[other]))
    end
    if ((1 << IndexW) != Entries) begin : g_range
      `BLSU_ASSERT(InsertInRange,
                   !insert_valid_i[lane] || (insert_index_i[lane] < IndexW'(Entries)))
    end
  end
  `BLSU_ASSERT(LowerTriangleZero, (older_q & ~upper) == '0)
endmodule
