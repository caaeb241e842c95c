// wk_dc_pkg: types of the interface between the load-store unit and the L1 data cache, and
// the cache geometry derived from wk_cfg_pkg (the modules check their parameters against it).
// doc/dcache.rst gives the timing and the meaning of every field.
package wk_dc_pkg;

  import wk_cfg_pkg::*;
  import wk_pkg::*;

  // Geometry of the configuration's cache
  localparam int unsigned DC_SETS = DCACHE_BYTES / (LINE_BYTES * DCACHE_WAYS);
  localparam int unsigned DC_SET_W = (DC_SETS > 1) ? $clog2(DC_SETS) : 1;
  localparam int unsigned DC_VIDX_W = LINE_OFF_W + DC_SET_W;  // virtual index incl. offset

  // Kind of an LSU access
  typedef enum logic [1:0] {
    DC_LOAD    = 2'd0,  // load or LR: return the word
    DC_STPROBE = 2'd1,  // store address: is the line present (fetch it if not)
    DC_STWRITE = 2'd2,  // committed store or SC: write bytes
    DC_AMO     = 2'd3   // read, modify and write one word atomically
  } wk_dc_kind_e;

  // Access offer at M1
  typedef struct packed {
    wk_dc_kind_e          kind;
    logic [DC_VIDX_W-1:0] vidx;    // virtual address bits: set, word, byte offset
    logic [1:0]           size;    // log2 bytes
    logic [7:0]           be;      // byte enables in the word (DC_STWRITE)
    wk_xlen_t             wdata;   // DC_STWRITE: bytes in their lanes; DC_AMO: operand
    wk_op_e               amo_op;  // operation of a DC_AMO
    logic                 priv;    // privileged access (AxPROT[0] of a fill)
    logic                 atomic;  // DC_STWRITE of an SC: done pulse for the sequencer
    logic [SQ_IDX_W-1:0]  sq_idx;  // DC_STWRITE: SQ entry, returned with the done pulse
  } wk_dc_req_t;

  // Outcome of an access at M3
  typedef enum logic [2:0] {
    DC_HIT    = 3'd0,  // data in rdata (load, AMO), line present, or write accepted
    DC_FILLBUF = 3'd1,  // load: data from the line buffer of an MSHR (fbdata)
    DC_MISS   = 3'd2,  // wait for MSHR mshr (load: for its beat; others: its free pulse)
    DC_FULL   = 3'd3,  // every MSHR busy: wait for mshr_avail
    DC_RETRY  = 3'd4,  // not performed (bank preempted, write buffer busy): offer again
    DC_FAULT  = 3'd5   // load: its beat arrived with a bus error
  } wk_dc_outcome_e;

  typedef struct packed {
    logic                     valid;
    wk_dc_outcome_e           outcome;
    logic [DCACHE_MSHR_W-1:0] mshr;
  } wk_dc_rsp_t;

  // A store write or AMO reached its bank
  typedef struct packed {
    logic                valid;
    logic                atomic;  // from the atomic sequencer (SC or AMO)
    logic [SQ_IDX_W-1:0] sq_idx;
    wk_xlen_t            wdata;   // the whole new word
  } wk_dc_done_t;

  // A fill beat arrived (from the bus interface or copied from the write-back buffer)
  typedef struct packed {
    logic                     valid;
    logic [DCACHE_MSHR_W-1:0] mshr;
    logic [1:0]               beat;   // paddr[5:4]
    logic [127:0]             data;
    logic                     err;
  } wk_dc_fill_t;

endpackage
