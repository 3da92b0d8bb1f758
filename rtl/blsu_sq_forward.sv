// Forwarding search of one load pipe: youngest older overlapping store of the load's thread.
module blsu_sq_forward
  import blsu_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,        // assertions only
    input  sq_probe_t                                 probe_i,       // P2, or the strict hold
    input  sq_search_t                                search_i,      // P3
    input  sq_vec_t                                   source_ok_i,   // live, translated, no fault
    input  sq_vec_t                                   thread_i,
    input  rob_id_t    [SqEntries-1:0]                rob_id_i,
    input  sq_vec_t                                   committed_i,
    input  pa_t        [SqEntries-1:0]                pa_i,
    input  byte_mask_t [SqEntries-1:0]                mask_i,
    input  sq_vec_t                                   split_i,       // second half below
    input  pa_t        [SqEntries-1:0]                pa_high_i,
    input  byte_mask_t [SqEntries-1:0]                mask_high_i,
    input  word_addr_t                                write_word_i,  // STA pipe S2
    input  byte_mask_t                                write_mask_i,
    input  sq_vec_t                                   write_low_i,
    input  sq_vec_t                                   write_high_i,
    input  sq_vec_t                                   data_valid_i,
    input  sq_vec_t                                   data_arrive_i,
    input  sq_vec_t                                   release_i,
    input  sq_vec_t                                   atomic_i,
    input  xdata_t     [SqEntries-1:0]                data_i,
    input  logic       [SqEntries-1:0][SqEntries-1:0] sq_older_i,
    output sq_found_t                                 found_o
);

  `include "blsu_assert.svh"

  // ADDRESS COMPARE, ONE CYCLE AHEAD
  // The probe is compared with the address each entry will hold in the search cycle, so the
  // search starts from flops. The entry addresses are read from their registers, and the
  // address that the STA pipe writes in this cycle has one compare of its own, which replaces
  // the registered result of the entry it goes to. The TLB answer then drives two compares
  // instead of every entry. A split store shows its two halves, and a load half overlaps at
  // most one of them.
  logic                       write_overlap;
  logic                       write_covers;
  sq_vec_t                    low_hit;
  sq_vec_t                    high_hit;
  sq_vec_t                    low_covers;
  sq_vec_t                    high_covers;
  sq_vec_t                    covers_next;
  sq_vec_t                    overlap_q;
  sq_vec_t                    on_high_q;  // the overlap is the second half
  sq_vec_t                    covers_q;

  assign write_overlap = write_word_i == probe_i.word && |(write_mask_i & probe_i.mask);
  assign write_covers  = (write_mask_i & probe_i.mask) == probe_i.mask;

  always_comb begin
    for (int unsigned entry = 0; entry < SqEntries; entry++) begin
      if (write_low_i[entry]) begin
        low_hit[entry]    = write_overlap;
        low_covers[entry] = write_covers;
      end else begin
        low_hit[entry] = pa_i[entry][PaW-1:WordOffW] == probe_i.word &&
            |(mask_i[entry] & probe_i.mask);
        low_covers[entry] = (mask_i[entry] & probe_i.mask) == probe_i.mask;
      end

      if (write_high_i[entry]) begin
        high_hit[entry]    = split_i[entry] && write_overlap;
        high_covers[entry] = write_covers;
      end else begin
        high_hit[entry] = split_i[entry] && pa_high_i[entry][PaW-1:WordOffW] == probe_i.word &&
            |(mask_high_i[entry] & probe_i.mask);
        high_covers[entry] = (mask_high_i[entry] & probe_i.mask) == probe_i.mask;
      end

      covers_next[entry] = high_hit[entry] ? high_covers[entry] : low_covers[entry];
    end
  end

  always_ff @(posedge clk_i) begin
    overlap_q <= low_hit | high_hit;
    on_high_q <= high_hit;
    covers_q  <= covers_next;
  end

  // CANDIDATES
  sq_vec_t                                candidate;
  logic    [SqEntries-1:0][SqEntries-1:0] younger;  // [i][j]: i allocated after j

  always_comb begin
    for (int unsigned entry = 0; entry < SqEntries; entry++) begin
      candidate[entry] = search_i.valid && source_ok_i[entry] && search_i.older_stores[entry] &&
          thread_i[entry] == search_i.thread && overlap_q[entry];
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
  assign found_o.covers = |(source & covers_q);
  assign found_o.data_valid = |(source & data_valid_i);
  assign found_o.atomic = |(source & atomic_i);
  assign found_o.index = source_index;
  assign found_o.rob_id = source_rob_id;
  assign found_o.committed = |(source & committed_i);
  assign found_o.data_arrive = |(source & data_arrive_i);
  assign found_o.freed = |(source & release_i);
  assign wide_data = {{XlenW{1'b0}}, source_data} << {source_offset, 3'b000};
  assign found_o.data = |(source & on_high_q) ? wide_data[2*XlenW-1:XlenW] : wide_data[XlenW-1:0];

  // ASSERTIONS
  // The assertions are disabled by the asynchronous reset, which Verilator reports as a
  // synchronous use of it.
  /* verilator lint_off SYNCASYNCNET */
  `BLSU_ASSERT_ONEHOT0(a_one_source, source)
  `BLSU_ASSERT(a_same_thread, hit |-> thread_i[source_index] == search_i.thread)
  `BLSU_ASSERT(a_source_older, hit |-> search_i.older_stores[source_index])
  `BLSU_ASSERT(a_search_mask, search_i.valid |-> search_i.mask != '0)
  `BLSU_ASSERT_ONEHOT0(a_one_write, write_low_i | write_high_i)
  `BLSU_ASSERT(a_write_halves, (write_low_i & write_high_i) == '0)

`ifndef SYNTHESIS
  sq_probe_t probe_q;

  always_ff @(posedge clk_i) begin
    probe_q <= probe_i;
  end

  `BLSU_ASSERT(a_probe_ahead,
               search_i.valid |-> search_i.word == probe_q.word && search_i.mask == probe_q.mask)
`endif
  `BLSU_COVER(c_forward_second_half, hit && |(source & on_high_q))

endmodule
