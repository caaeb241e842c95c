// wk_ren_ckpt: allocation and release of the rename checkpoints (branch tags).
// A held bit per checkpoint and, per checkpoint, the mask of the checkpoints older than it.
// Combinational (R1): the j-th requesting slot of the group gets the j-th lowest free checkpoint
// (wk_find_first_n over the free bits, no search loop); alloc_ok_o says every request is met;
// alloc_mask_o[k] is slot k's br_mask: the held checkpoints, less the one resolved in this
// cycle, plus those taken by older slots. alloc_room_o says at least REN_W checkpoints are
// free (from the held bits only). At the edge:
// - alloc_fire_i: the requests' checkpoints become held, with their masks as older-masks;
// - resolve_i: checkpoint resolve_tag_i is released and its bit cleared in every older-mask;
//   with mispredict_i, every held checkpoint whose older-mask has that bit is released too;
// - flush_i: every checkpoint is released.
// A checkpoint released at an edge can be taken from the next cycle.
module wk_ren_ckpt #(
    parameter  int unsigned CKPTS = wk_cfg_pkg::BR_CHECKPOINTS,      // checkpoints
    parameter  int unsigned REN_W = wk_cfg_pkg::DECODE_W,            // renamed ops per cycle
    localparam int unsigned TagW  = (CKPTS > 1) ? $clog2(CKPTS) : 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Allocation (R1)
    input  logic [REN_W-1:0]            alloc_req_i,    // slot takes a checkpoint
    input  logic                        alloc_fire_i,   // the group is renamed at this edge
    output logic                        alloc_ok_o,     // enough free for every request
    output logic                        alloc_room_o,   // at least REN_W free (held bits only)
    output logic [REN_W-1:0][ TagW-1:0] alloc_tag_o,    // checkpoint of each requesting slot
    output logic [REN_W-1:0][CKPTS-1:0] alloc_mask_o,   // br_mask of each slot
    output logic [CKPTS-1:0]            held_o,         // checkpoints held
    // Resolution and flush
    input  logic                        resolve_i,      // a checkpointed op resolved
    input  logic [ TagW-1:0]            resolve_tag_i,
    input  logic                        mispredict_i,   // with resolve_i
    input  logic                        flush_i
);

  if (CKPTS < 1 || REN_W < 1 || REN_W > CKPTS) begin : g_bad_param
    $error("wk_ren_ckpt: need 1 <= REN_W <= CKPTS");
  end

  localparam int unsigned RankW = $clog2(REN_W + 1);

  // ---- State
  logic [CKPTS-1:0] held_q;
  logic [CKPTS-1:0] older_q[CKPTS];  // older_q[t]: checkpoints older than t

  assign held_o = held_q;

  // ---- The REN_W lowest free checkpoints, in index order
  logic [REN_W-1:0][CKPTS-1:0] free_gnt;
  logic [REN_W-1:0]            free_valid;
  logic [REN_W-1:0][ TagW-1:0] free_tag;

  wk_find_first_n #(
      .N(CKPTS),
      .K(REN_W)
  ) u_find_free (
      .req_i  (~held_q),
      .gnt_o  (free_gnt),
      .valid_o(free_valid)
  );

  for (genvar r = 0; r < REN_W; r++) begin : g_rank
    if (CKPTS > 1) begin : g_enc
      wk_onehot_to_bin #(
          .N(CKPTS)
      ) u_tag (
          .onehot_i(free_gnt[r]),
          .bin_o   (free_tag[r])
      );
    end else begin : g_single
      assign free_tag[r] = '0;
    end
  end

  // ---- Slot k takes the rank given by the number of older requesting slots
  logic [REN_W:0][RankW-1:0] req_before;
  always_comb begin
    for (int unsigned k = 0; k <= REN_W; k++) begin
      req_before[k] = '0;
      for (int unsigned j = 0; j < k; j++) req_before[k] = req_before[k] + RankW'(alloc_req_i[j]);
    end
  end

  logic [CKPTS-1:0] resolve_oh;  // checkpoint resolved in this cycle
  always_comb begin
    resolve_oh = '0;
    if (resolve_i) resolve_oh[resolve_tag_i] = 1'b1;
  end

  logic [REN_W-1:0][CKPTS-1:0] slot_gnt;  // checkpoint taken by slot k, one-hot or zero
  logic [REN_W:0][CKPTS-1:0] taken_before;  // checkpoints taken by slots older than k
  logic [REN_W-1:0] slot_ok;
  always_comb begin
    for (int unsigned k = 0; k < REN_W; k++) begin
      slot_gnt[k]    = '0;
      slot_ok[k]     = !alloc_req_i[k];
      alloc_tag_o[k] = '0;
      for (int unsigned r = 0; r < REN_W; r++) begin
        if (alloc_req_i[k] && (req_before[k] == RankW'(r))) begin
          slot_gnt[k]    = free_gnt[r];
          slot_ok[k]     = free_valid[r];
          alloc_tag_o[k] = free_tag[r];
        end
      end
    end
  end

  // Slots older than k take exactly the ranks below req_before[k]
  always_comb begin
    for (int unsigned k = 0; k <= REN_W; k++) begin
      taken_before[k] = '0;
      for (int unsigned r = 0; r < REN_W; r++) begin
        if (RankW'(r) < req_before[k]) taken_before[k] = taken_before[k] | free_gnt[r];
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < REN_W; k++) begin
      alloc_mask_o[k] = (held_q & ~resolve_oh) | taken_before[k];
    end
  end

  assign alloc_ok_o   = &slot_ok;

  // At least REN_W free checkpoints, whatever the group asks: a function of held_q alone, so
  // that rename's ready does not wait for this cycle's requests.
  assign alloc_room_o = free_valid[REN_W-1];

  // ---- Release
  logic [CKPTS-1:0] release_set;
  always_comb begin
    release_set = resolve_oh;
    if (resolve_i && mispredict_i) begin
      for (int unsigned t = 0; t < CKPTS; t++) begin
        if (held_q[t] && older_q[t][resolve_tag_i]) release_set[t] = 1'b1;
      end
    end
  end

  // ---- Next state
  logic [CKPTS-1:0] held_d;
  logic [CKPTS-1:0] older_d  [CKPTS];
  logic [CKPTS-1:0] older_en;
  always_comb begin
    if (flush_i) held_d = '0;
    else held_d = (held_q & ~release_set) | (alloc_fire_i ? taken_before[REN_W] : '0);
  end

  always_comb begin
    for (int unsigned t = 0; t < CKPTS; t++) begin
      older_en[t] = resolve_i;
      older_d[t]  = older_q[t] & ~resolve_oh;
      for (int unsigned k = 0; k < REN_W; k++) begin
        if (alloc_fire_i && slot_gnt[k][t]) begin
          older_en[t] = 1'b1;
          older_d[t]  = alloc_mask_o[k];
        end
      end
    end
  end

  // ---- Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      for (int unsigned t = 0; t < CKPTS; t++) older_q[t] <= '0;
    end else begin
      held_q <= held_d;
      for (int unsigned t = 0; t < CKPTS; t++) begin
        if (older_en[t]) older_q[t] <= older_d[t];
      end
    end
  end

endmodule
