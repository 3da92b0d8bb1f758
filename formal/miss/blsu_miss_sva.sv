// Temporal form of the miss table properties, bound into the formal harness.
module blsu_miss_sva
  import blsu_pkg::*;
#(
    parameter int unsigned Requesters = 3
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         strict_i,
    input mshr_req_t  [ Requesters-1:0] req_i,
    input mshr_resp_t [ Requesters-1:0] resp,
    input logic                         fill_valid_i,
    input mshr_idx_t                    fill_mshr_i,
    input logic                         send,
    input mshr_idx_t                    send_index,
    input mshr_vec_t                    held_q,
    input mshr_vec_t                    sent_q,
    input line_addr_t [MshrEntries-1:0] line_q,
    input thread_t    [MshrEntries-1:0] owner_q
);

  for (genvar i = 0; i < MshrEntries; i++) begin : g_entry
    for (genvar j = i + 1; j < MshrEntries; j++) begin : g_other
      s_one_entry_per_line :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (held_q[i] && held_q[j] && (line_q[i] == line_q[j])) |-> (strict_i && (owner_q[i] != owner_q[j])));
    end
  end

  for (genvar r = 0; r < Requesters; r++) begin : g_grant
    s_grant_holds_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (resp[r].granted && !(fill_valid_i && (fill_mshr_i == resp[r].index)))
        |=> (held_q[$past(
        resp[r].index
    )] && (line_q[$past(
        resp[r].index
    )] == $past(
        req_i[r].line
    ))));
  end

  s_send_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send |-> (held_q[send_index] && !sent_q[send_index]));

endmodule

bind blsu_miss_formal blsu_miss_sva #(
    .Requesters(Requesters)
) u_sva (
    .clk_i,
    .rst_ni,
    .strict_i  (config_i.strict),
    .req_i,
    .resp,
    .fill_valid_i,
    .fill_mshr_i,
    .send,
    .send_index(miss.mshr),
    .held_q,
    .sent_q,
    .line_q    (u_miss.line_q),
    .owner_q   (u_miss.owner_q)
);
