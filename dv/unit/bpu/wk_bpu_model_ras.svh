// wk_bpu_model_ras: reference model of the return stack: circular words of PC[63:1] with a valid
// bit each and a pointer at the top word. Push pre-increments, pop decrements, both wrap;
// a checkpoint is the pointer with the word at it, and a repair restores exactly those.
class wk_bpu_model_ras;
  logic        [62:0] word    [RasEntries];
  bit                 valid   [RasEntries];
  int unsigned        ptr;
  int unsigned        n_push;
  int unsigned        n_pop;
  int unsigned        n_wraps;

  function new();
    reset();
  endfunction

  function void reset();
    ptr = 0;
    foreach (valid[i]) begin
      valid[i] = 0;
      word[i]  = '0;
    end
  endfunction

  function bit top_valid();
    return valid[ptr];
  endfunction

  function logic [63:0] top();
    return {word[ptr], 1'b0};
  endfunction

  function void push(logic [63:0] addr);
    ptr = (ptr + 1) % RasEntries;
    if (ptr == 0) n_wraps++;
    word[ptr]  = addr[63:1];
    valid[ptr] = 1;
    n_push++;
  endfunction

  function void pop();
    ptr = (ptr + RasEntries - 1) % RasEntries;
    n_pop++;
  endfunction

  function void restore(wk_bpu_ckpt_t c);
    ptr = int'(c.ras_ptr);
    word[ptr] = c.ras_top;
    valid[ptr] = c.ras_top_valid;
  endfunction
endclass
