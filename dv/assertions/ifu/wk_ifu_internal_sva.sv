// wk_ifu_internal_sva: checker of the fetch unit's internal queues and pipeline (doc/ifu.rst):
// FBQ and instruction-buffer counts, the F1 read never overwriting a waiting F2 access, the
// buffer written only with room, fill beats only for filling MSHRs, allocation of free MSHRs
// only, no two MSHRs for one line, no access of a squashed block left in F1 to F3, and a
// pending half completed only by its own or the next block.
// Bound into every wk_ifu by wk_ifu_bind.sv (it reads the submodules' signals by name).
module wk_ifu_internal_sva #(
    parameter int unsigned IBUF_ENTRIES = wk_cfg_pkg::IBUF_ENTRIES,
    parameter int unsigned ICACHE_MSHRS = wk_cfg_pkg::ICACHE_MSHRS
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic [                       2:0]       fbq_count,
    input logic                                    f1_read,
    input logic                                    f2_valid,
    input logic                                    f3_free,
    input logic [$clog2(IBUF_ENTRIES+1)-1:0]       ibuf_count,
    input logic                                    ibuf_write,
    input logic [                       3:0]       ibuf_write_count,
    input logic [$clog2(IBUF_ENTRIES+1)-1:0]       ibuf_free,
    input logic                                    beat_valid,
    input logic [                       1:0]       beat_mshr,
    input logic [          ICACHE_MSHRS-1:0][ 1:0] mshr_state,
    input logic                                    alloc,
    input logic                                    mshr_free,
    input logic                                    squash,
    input logic                                    f1_valid,
    input logic                                    f1_drop,
    input logic                                    f1_adv,
    input logic                                    f2_drop,
    input logic                                    f3_valid,
    input logic                                    f3_drop,
    input logic                                    pend_valid,
    input logic                                    f3_first,
    input logic                                    f3_skip,
    input logic [     wk_pkg::FTQ_IDX_W-1:0]       f3_ftq,
    input logic [     wk_pkg::FTQ_IDX_W-1:0]       pend_ftq,
    input logic [          ICACHE_MSHRS-1:0][55:6] mshr_line,
    input logic [          ICACHE_MSHRS-1:0]       mshr_drop
);

  localparam logic [1:0] StateFill = 2'd2;

  a_fbq_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fbq_count <= 3'd4);
  a_f1_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f1_read |-> !f2_valid || f3_free);
  a_ibuf_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ibuf_count <= IBUF_ENTRIES);
  a_ibuf_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ibuf_write |-> ibuf_write_count <= ibuf_free);
  a_beat_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid |-> (beat_mshr < ICACHE_MSHRS)
                                  && (mshr_state[beat_mshr] == StateFill));
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> mshr_free);

  // A squash leaves no access of a dropped block in F1, F2 or F3.
  a_squash_f1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   squash && f1_valid && f1_drop |=> !f1_valid);
  a_squash_f1_adv :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   squash && f1_valid && f1_drop && f1_adv |=> !f2_valid);
  a_squash_f2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   squash && f2_valid && f2_drop |=> !f2_valid);
  a_squash_f3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   squash && f3_valid && f3_drop |=> !f3_valid);

  // A pending half is completed by its own block's next access or, carried across a line end,
  // by the first access of the next block, which then skips the parcel it completes.
  a_pend_next_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   f3_valid && f3_first && pend_valid |-> f3_skip
                                                          && (pend_ftq == f3_ftq - 1'b1));

  // No two MSHRs that will install hold the same line (a line is never cached twice in a set).
  for (genvar a = 0; a < ICACHE_MSHRS; a++) begin : g_mshr_a
    for (genvar b = a + 1; b < ICACHE_MSHRS; b++) begin : g_mshr_b
      a_distinct_lines :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       mshr_state[a] != 2'd0 && mshr_state[b] != 2'd0 && !mshr_drop[a]
                       && !mshr_drop[b] |-> mshr_line[a] != mshr_line[b]);
    end
  end

endmodule
