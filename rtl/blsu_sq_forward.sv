// Forwarding search of one load pipe: youngest older overlapping store of the load's thread.
module blsu_sq_forward
  import blsu_pkg::*;
(
    input  logic                                      clk_i,         // assertions only
    input  logic                                      rst_ni,        // assertions only
    input  sq_search_t                                search_i,
    input  sq_vec_t                                   source_ok_i,   // live, translated, no fault
    input  sq_vec_t                                   thread_i,
    input  rob_id_t    [SqEntries-1:0]                rob_id_i,
    input  sq_vec_t                                   committed_i,
    input  pa_t        [SqEntries-1:0]                pa_i,
    input  byte_mask_t [SqEntries-1:0]                mask_i,
    input  sq_vec_t                                   split_i,       // second half below
    input  pa_t        [SqEntries-1:0]                pa_high_i,
    input  byte_mask_t [SqEntries-1:0]                mask_high_i,
    input  sq_vec_t                                   data_valid_i,
    input  sq_vec_t                                   atomic_i,
    input  xdata_t     [SqEntries-1:0]                data_i,
    input  logic       [SqEntries-1:0][SqEntries-1:0] sq_older_i,
    output sq_found_t                                 found_o
);

  `include "blsu_assert.svh"

  // CANDIDATES
  // A split store shows its two halves, and a load half overlaps at most one of them
  sq_vec_t                                candidate;
  sq_vec_t                                low_hit;
  sq_vec_t                                on_high;  // the overlap is the second half
  sq_vec_t                                covers;
  byte_mask_t [SqEntries-1:0]             match_mask;
  logic    [SqEntries-1:0][SqEntries-1:0] younger;  // [i][j]: i allocated after j

  always_comb begin
    for (int unsigned entry = 0; entry < SqEntries; entry++) begin
      low_hit[entry] = pa_i[entry][PaW-1:WordOffW] == search_i.word &&
          |(mask_i[entry] & search_i.mask);
      on_high[entry] = split_i[entry] && pa_high_i[entry][PaW-1:WordOffW] == search_i.word &&
          |(mask_high_i[entry] & search_i.mask);
      candidate[entry] = search_i.valid && source_ok_i[entry] && search_i.older_stores[entry] &&
          thread_i[entry] == search_i.thread && (low_hit[entry] || on_high[entry]);
      match_mask[entry] = on_high[entry] ? mask_high_i[entry] : mask_i[entry];
      covers[entry] = (match_mask[entry] & search_i.mask) == search_i.mask;
    end
  end

  for (genvar row = 0; row < SqEntries; row++) begin : g_younger_row
    for (genvar column = 0; column < SqEntries; column++) begin : g_younger_column
      assign younger[row][column] = sq_older_i[column][row];
    end
  end

  // YOUNGEST CANDIDATE
  sq_vec_t source;
  logic    hit;
  sq_idx_t source_index;

  blsu_pick_oldest #(
      .Entries(SqEntries)
  ) u_youngest (
      .clk_i,
      .rst_ni,
      .req_i   (candidate),
      .older_i (younger),
      .valid_o (hit),
      .onehot_o(source),
      .index_o (source_index)
  );

  // SOURCE READ
  // The store data is shifted as one 16-byte value, whose upper word is the second half
  logic    [2*XlenW-1:0]  wide_data;
  xdata_t                 source_data;
  logic    [WordOffW-1:0] source_offset;
  rob_id_t                source_rob_id;

  always_comb begin
    source_data   = '0;
    source_offset = '0;
    source_rob_id = '0;
    for (int unsigned entry = 0; entry < SqEntries; entry++) begin
      if (source[entry]) begin
        source_data   = source_data | data_i[entry];
        source_offset = source_offset | pa_i[entry][WordOffW-1:0];
        source_rob_id = source_rob_id | rob_id_i[entry];
      end
    end
  end

  assign found_o.hit = hit;
  assign found_o.covers = |(source & covers);
  assign found_o.data_valid = |(source & data_valid_i);
  assign found_o.atomic = |(source & atomic_i);
  assign found_o.index = source_index;
  assign found_o.rob_id = source_rob_id;
  assign found_o.committed = |(source & committed_i);
  assign wide_data = {{XlenW{1'b0}}, source_data} << {source_offset, 3'b000};
  assign found_o.data = |(source & on_high) ? wide_data[2*XlenW-1:XlenW] : wide_data[XlenW-1:0];

  // ASSERTIONS
  // The assertions are disabled by the asynchronous reset, which Verilator reports as a
  // synchronous use of it.
  /* verilator lint_off SYNCASYNCNET */
  `BLSU_ASSERT_ONEHOT0(a_one_source, source)
  `BLSU_ASSERT(a_same_thread, hit |-> thread_i[source_index] == search_i.thread)
  `BLSU_ASSERT(a_source_older, hit |-> search_i.older_stores[source_index])
  `BLSU_ASSERT(a_search_mask, search_i.valid |-> search_i.mask != '0)
  `BLSU_COVER(c_forward_second_half, hit && |(source & on_high))

endmodule
