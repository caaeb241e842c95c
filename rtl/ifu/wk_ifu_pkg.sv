// wk_ifu_pkg: types shared by the modules of the fetch unit (doc/ifu.rst): the access
// descriptor of the F1 and F2 stages, the F3 window, the resteer candidate, and the age
// function of FTQ indices used for squashes. No logic.
package wk_ifu_pkg;

  import wk_pkg::*;

  localparam int unsigned WIN_PARCELS = 9;  // parcels of an access window (18 bytes)
  localparam int unsigned WIN_STARTS = 8;  // window parcels where an instruction may start
  localparam int unsigned MAX_SLOTS = WIN_STARTS + 1;  // instructions per access (pending + 8)
  localparam int unsigned LINE_WORDS = 8;  // 64-bit words (data banks) per line
  localparam int unsigned LINE_PARCELS = LINE_BYTES / 2;
  localparam int unsigned FBQ_DEPTH = 4;  // fetch block queue entries
  localparam int unsigned FBQ_PTR_W = 2;
  localparam int unsigned CNT_W = 4;  // parcel and slot counts, 0 to 9

  typedef logic [CNT_W-1:0] wk_ifu_cnt_t;
  typedef logic [FBQ_PTR_W-1:0] wk_ifu_fbq_ptr_t;

  // Access kinds of a block (doc/ifu.rst, fetch blocks and accesses).
  typedef enum logic [1:0] {
    ACC_FIRST    = 2'd0,
    ACC_SECOND   = 2'd1,
    ACC_LINE_END = 2'd2
  } wk_ifu_acc_e;

  // One access, from the sequencer through F1 and F2.
  typedef struct packed {
    wk_vaddr_t       addr;         // address of window parcel 0
    wk_ifu_acc_e     kind;
    logic            last;         // last access of its block
    logic            reaches_end;  // the window holds the block's end parcel as a start
    wk_ifu_cnt_t     n_start;      // window parcels where instructions may start (0 to 8)
    wk_ifu_cnt_t     n_valid;      // valid window parcels (n_start, or n_start + 1)
    wk_ifu_fbq_ptr_t fbq_ptr;      // FBQ entry of the block
    wk_ftq_idx_t     ftq_idx;
    logic            force_fault;  // replay of an access whose line fill failed
  } wk_ifu_acc_t;

  // The F3 register: an access, its block and its window.
  typedef struct packed {
    wk_ifu_acc_t                  acc;
    wk_fetch_req_t                blk;
    logic                         fault;        // every parcel of the access faulted
    wk_exc_cause_e                fault_cause;  // ITLB cause, or access fault after a fill error
    logic [WIN_PARCELS-1:0][15:0] parcels;
  } wk_ifu_win_t;

  // Resteer candidate kinds (doc/ifu.rst, resteer candidate table).
  typedef enum logic [2:0] {
    CAND_CHECK = 3'd0,  // predicted taken direct branch: resteer if the target differs
    CAND_JAL   = 3'd1,  // jal not predicted (or of another type): write, taken, to target
    CAND_COND  = 3'd2,  // conditional branch predicted as another type: write, fall through
    CAND_JALR  = 3'd3,  // jalr predicted as a direct type: write its class, predicted target
    CAND_ALIAS = 3'd4   // no branch where one was predicted: invalidate, fall through
  } wk_ifu_cand_e;

  // F3 to F4: the first resteer candidate of an access.
  typedef struct packed {
    wk_ifu_cand_e  kind;
    wk_ftq_idx_t   ftq_idx;
    wk_vaddr_t     pc;           // PC of the candidate instruction (or parcel)
    logic          rvc;          // 16-bit: fall-through is pc + 2
    logic [20:0]   imm;          // J or B offset, sign in bit 20
    wk_br_type_e   br_type;      // decoded type (for BTB writes)
    wk_fetch_off_t br_off;       // the candidate's PC[4:1]
    wk_vaddr_t     pred_target;  // the block's predicted target
  } wk_ifu_cand_t;

  // Distance of block idx from the fetch pointer nxt, 1 to FTQ_ENTRIES (0 reads as
  // FTQ_ENTRIES). With c the oldest block a squash drops, x is dropped when
  // ftq_dist(nxt, x) <= ftq_dist(nxt, c). FTQ_ENTRIES is a power of two.
  function automatic logic [FTQ_IDX_W:0] ftq_dist(wk_ftq_idx_t nxt, wk_ftq_idx_t idx);
    wk_ftq_idx_t diff;
    diff = nxt - idx;
    return (diff == '0) ? (FTQ_IDX_W + 1)'(wk_cfg_pkg::FTQ_ENTRIES) : {1'b0, diff};
  endfunction

endpackage
