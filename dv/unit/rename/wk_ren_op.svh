// wk_ren_op: one micro-op as the models track it, from rename to commit.
class wk_ren_op;
  wk_uop_t     uop;  // the renamed op (pointers filled at dispatch)
  int unsigned seq;  // program order
  bit          takes_lq;
  bit          takes_sq;
  bit          in_iq;  // waiting in its issue queue
  bit          issued;
  int unsigned done_at;  // cycle from which it is complete (after issue)
  bit          resolved;  // a checkpointed op resolved in an earlier cycle
  bit          killed;
  // Speculative maps just after this op (checkpointed ops): the state a mispredict restores
  wk_preg_t    snap_int                                                    [32];
  wk_preg_t    snap_fp                                                     [32];
endclass
