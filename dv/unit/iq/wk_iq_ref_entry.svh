// wk_iq_ref_entry: the reference scheduler's state of one queued op: bound port, per-operand
// ready bit and shadow, the main and data halves (pending, spec) and the held branch mask.
class wk_iq_ref_entry;
  wk_iq_tb_op  op;
  int unsigned port;
  bit          split;  // the data half issues rs2 on the store-data port
  bit          ready                                                     [OPS_MAX];
  wk_shadow_t  shadow                                                    [OPS_MAX];
  bit          main_pend;
  bit          main_spec;
  bit          std_pend;
  bit          std_spec;
  wk_br_mask_t mask;

  function new(wk_iq_tb_op op_i, int unsigned port_i, bit split_i, wk_br_mask_t mask_i);
    op = op_i;
    port = port_i;
    split = split_i;
    mask = mask_i;
    main_pend = 1'b1;
    main_spec = 1'b0;
    std_pend = split_i;
    std_spec = 1'b0;
    for (int unsigned o = 0; o < OPS_MAX; o++) begin
      ready[o]  = op_i.dis_ready[o];
      shadow[o] = op_i.dis_shadow[o];
    end
  endfunction

  // Operand o is needed by the main half (data half: rs2 of a split entry only)
  function bit main_needs(int unsigned o);
    return !(split && (o == OPD_RS2));
  endfunction
endclass
