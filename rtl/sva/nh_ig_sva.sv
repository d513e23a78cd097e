// Assertions of ingest, bound into every nh_ig and nh_ig_asm
module nh_ig_sva #(
    parameter ZMAX = 64,
    parameter ENGINES = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [1:0] ig_alloc_valid,
    input wire [2:0] ig_alloc_slot0,
    input wire [2:0] ig_alloc_slot1,
    input wire [ENGINES-1:0] ig_wr_valid,
    input wire [ENGINES*3-1:0] ig_wr_slot,
    input wire [ENGINES-1:0] ig_wq_overrun,
    input wire [ENGINES-1:0] ig_ovr_valid,
    input wire [ENGINES-1:0] ig_ovr_ack,
    input wire dc_ig_rd_valid,
    input wire [2:0] dc_ig_rd_slot,
    input wire dc_ig_release_valid,
    input wire [2:0] dc_ig_release_slot,
    input wire sc_ig_admit,
    input wire ig_sc_head_valid,
    input wire [2:0] ig_sc_head_slot,
    input wire [3:0] ig_sc_level,
    input wire [7:0] ig_slot_busy,
    input wire [15:0] ig_slot_state,
    input wire [63:0] older
);

  `include "nh_defs.vh"

  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_FILL = 2'd1;
  localparam [1:0] SLOT_WAIT = 2'd2;
  localparam [1:0] SLOT_ADMIT = 2'd3;

  function automatic [1:0] state_of(input [2:0] slot);
    state_of = ig_slot_state[slot*2+:2];
  endfunction

  // accesses per slot memory
  function automatic [3:0] accesses(input [2:0] slot);
    accesses = 4'(dc_ig_rd_valid && dc_ig_rd_slot == slot);
    for (int e = 0; e < ENGINES; e++) begin
      accesses = accesses + 4'(ig_wr_valid[e] && ig_wr_slot[e*3+:3] == slot);
    end
  endfunction

  genvar k;
  generate
    for (k = 0; k < ING_SLOTS; k = k + 1) begin : g_slot
      one_access :
      assert property (@(posedge clk) disable iff (!rst_n) accesses(3'(k)) <= 4'd1);
    end
  endgenerate

  generate
    for (k = 0; k < ENGINES; k = k + 1) begin : g_engine
      write_filling :
      assert property (@(posedge clk) disable iff (!rst_n) ig_wr_valid[k] |-> state_of(
          ig_wr_slot[k*3+:3]
      ) == SLOT_FILL);

      queue_report :
      assert property (@(posedge clk) disable iff (!rst_n)
          ig_wq_overrun[k] |-> !ig_ovr_valid[k] || ig_ovr_ack[k]);

      // The write queue is sized so that it never overruns while a slot is free.
      queue_room :
      assert property (@(posedge clk) disable iff (!rst_n) ig_wq_overrun[k] |-> &ig_slot_busy);
    end
  endgenerate

  read_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) dc_ig_rd_valid |-> state_of(
      dc_ig_rd_slot
  ) == SLOT_ADMIT);

  release_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) dc_ig_release_valid |-> state_of(
      dc_ig_release_slot
  ) == SLOT_ADMIT);

  // free list
  alloc_free0 :
  assert property (@(posedge clk) disable iff (!rst_n) ig_alloc_valid[0] |-> state_of(
      ig_alloc_slot0
  ) == SLOT_FREE);

  alloc_free1 :
  assert property (@(posedge clk) disable iff (!rst_n) ig_alloc_valid[1] |-> state_of(
      ig_alloc_slot1
  ) == SLOT_FREE);

  alloc_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_alloc_valid == 2'b11 |-> ig_alloc_slot0 != ig_alloc_slot1);

  alloc_takes :
  assert property (@(posedge clk) disable iff (!rst_n) ig_alloc_valid[0] |=> state_of(
      $past(ig_alloc_slot0)
  ) == SLOT_FILL);

  // level
  level_count :
  assert property (@(posedge clk) disable iff (!rst_n) ig_sc_level == 4'($countones(ig_slot_busy)));

  level_step :
  assert property (@(posedge clk) disable iff (!rst_n) ig_sc_level <= $past(
      ig_sc_level
  ) + 4'($countones(
      $past(ig_alloc_valid)
  )));

  // head order
  function automatic logic older_waiting(input [2:0] slot);
    older_waiting = 1'b0;
    for (int j = 0; j < ING_SLOTS; j++) begin
      if (state_of(3'(j)) == SLOT_WAIT && older[j*ING_SLOTS+int'(slot)]) older_waiting = 1'b1;
    end
  endfunction

  head_waits :
  assert property (@(posedge clk) disable iff (!rst_n) ig_sc_head_valid |-> state_of(
      ig_sc_head_slot
  ) == SLOT_WAIT);

  head_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) ig_sc_head_valid |-> !older_waiting(
      ig_sc_head_slot
  ));

  admit_head :
  assert property (@(posedge clk) disable iff (!rst_n) sc_ig_admit |-> ig_sc_head_valid);

  generate
    for (k = 0; k < ING_SLOTS * ING_SLOTS; k = k + 1) begin : g_age
      if (k / ING_SLOTS < k % ING_SLOTS) begin : g_pair
        age_order :
        assert property (@(posedge clk) disable iff (!rst_n)
            ig_slot_busy[k/ING_SLOTS] && ig_slot_busy[k%ING_SLOTS] |->
            older[k] != older[(k%ING_SLOTS)*ING_SLOTS+k/ING_SLOTS]);
      end
    end
  endgenerate

endmodule

module nh_ig_asm_sva #(
    parameter ZMAX = 64
) (
    input wire clk,
    input wire rst_n,
    input wire merge_part,
    input wire [3:0] present,
    input wire [3:0] info_word,
    input wire [3:0] par_word,
    input wire [3:0] part_word,
    input wire [3:0] count
);

  `include "nh_defs.vh"

  logic [IWORD_W-1:0] first_word;

  always_comb begin
    casez (present)
      4'b???1: first_word = info_word;
      4'b??10: first_word = info_word + 4'd1;
      4'b?100: first_word = par_word;
      4'b1000: first_word = par_word + 4'd1;
      default: first_word = part_word + 4'd1;
    endcase
  end

  partial_word :
  assert property (@(posedge clk) disable iff (!rst_n) merge_part |-> first_word == part_word);

  queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 4'd5);

endmodule

// The proofs read this file at their own sizes, where these checkers do not fit.
`ifndef FORMAL

bind nh_ig nh_ig_sva #(
    .ZMAX   (ZMAX),
    .ENGINES(ENGINES)
) u_nh_ig_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .ig_alloc_valid     (ig_alloc_valid),
    .ig_alloc_slot0     (ig_alloc_slot0),
    .ig_alloc_slot1     (ig_alloc_slot1),
    .ig_wr_valid        (ig_wr_valid),
    .ig_wr_slot         (ig_wr_slot),
    .ig_wq_overrun      (ig_wq_overrun),
    .ig_ovr_valid       (ig_ovr_valid),
    .ig_ovr_ack         (ig_ovr_ack),
    .dc_ig_rd_valid     (dc_ig_rd_valid),
    .dc_ig_rd_slot      (dc_ig_rd_slot),
    .dc_ig_release_valid(dc_ig_release_valid),
    .dc_ig_release_slot (dc_ig_release_slot),
    .sc_ig_admit        (sc_ig_admit),
    .ig_sc_head_valid   (ig_sc_head_valid),
    .ig_sc_head_slot    (ig_sc_head_slot),
    .ig_sc_level        (ig_sc_level),
    .ig_slot_busy       (ig_slot_busy),
    .ig_slot_state      (ig_slot_state),
    .older              (u_slots.older_q)
);

bind nh_ig_asm nh_ig_asm_sva #(
    .ZMAX(ZMAX)
) u_nh_ig_asm_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .merge_part(merge_part),
    .present   (ig_present_s5),
    .info_word (ig_info_word_s5),
    .par_word  (ig_par_word_s5),
    .part_word (wq_part_word_q),
    .count     (wq_count_q)
);

`endif

// Slot ownership and arrival order, against a shadow of the slots that
// follows only the unit's inputs. It is also the property set of the ingest
// slot proof.
module nh_ig_slots_sva #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    ig_alloc_valid,
    ig_alloc_slot0,
    ig_alloc_slot1,
    ig_alloc_tag0,
    ig_alloc_tag1,
    gs_tag_aborted,
    sc_ig_admit,
    dc_ig_release_valid,
    dc_ig_release_slot,
    ig_slot_free,
    ig_sc_head_valid,
    ig_sc_head_slot,
    ig_sc_head_tag,
    ig_slot_tags
);

  `include "nh_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [1:0] ig_alloc_valid;
  input wire [ISLOT_W-1:0] ig_alloc_slot0;
  input wire [ISLOT_W-1:0] ig_alloc_slot1;
  input wire [TAG_W-1:0] ig_alloc_tag0;
  input wire [TAG_W-1:0] ig_alloc_tag1;
  input wire [BT_DEPTH-1:0] gs_tag_aborted;
  input wire sc_ig_admit;
  input wire dc_ig_release_valid;
  input wire [ISLOT_W-1:0] dc_ig_release_slot;
  input wire [ING_SLOTS-1:0] ig_slot_free;
  input wire ig_sc_head_valid;
  input wire [ISLOT_W-1:0] ig_sc_head_slot;
  input wire [TAG_W-1:0] ig_sc_head_tag;
  input wire [ING_SLOTS*TAG_W-1:0] ig_slot_tags;

  // shadow slots
  // A slot is pending from allocation until it is admitted or its burst is
  // aborted, and owned from admission until the decoder releases it.
  reg [ING_SLOTS-1:0] pend_q;
  reg [ING_SLOTS-1:0] own_q;
  reg [ING_SLOTS*TAG_W-1:0] tag_q;
  reg [ING_SLOTS*ING_SLOTS-1:0] before_q;

  wire [ING_SLOTS-1:0] one = {{(ING_SLOTS - 1) {1'b0}}, 1'b1};
  wire [ING_SLOTS-1:0] alloc0 = ig_alloc_valid[0] ? (one << ig_alloc_slot0) : {ING_SLOTS{1'b0}};
  wire [ING_SLOTS-1:0] alloc1 = ig_alloc_valid[1] ? (one << ig_alloc_slot1) : {ING_SLOTS{1'b0}};
  wire admit_valid = sc_ig_admit && ig_sc_head_valid;
  wire [ING_SLOTS-1:0] admit = admit_valid ? (one << ig_sc_head_slot) : {ING_SLOTS{1'b0}};
  wire [ING_SLOTS-1:0] freed = dc_ig_release_valid ? (one << dc_ig_release_slot) : {ING_SLOTS{1'b0}};
  reg [ING_SLOTS-1:0] drop;
  reg [ING_SLOTS-1:0] older_pending;
  reg [ING_SLOTS*ING_SLOTS-1:0] before_next;
  integer i;
  integer j;

  always @* begin
    for (i = 0; i < ING_SLOTS; i = i + 1) begin
      drop[i] = pend_q[i] && gs_tag_aborted[tag_q[i*TAG_W+:TAG_W]] && !admit[i];
      older_pending[i] = 1'b0;
      for (j = 0; j < ING_SLOTS; j = j + 1) begin
        if (pend_q[j] && before_q[j*ING_SLOTS+i]) older_pending[i] = 1'b1;
      end
    end
  end

  // A new codeword comes after every codeword still pending, and the second
  // of a cycle after the first.
  always @* begin
    before_next = before_q;
    for (i = 0; i < ING_SLOTS; i = i + 1) begin
      for (j = 0; j < ING_SLOTS; j = j + 1) begin
        if (alloc0[j] || alloc1[j]) before_next[i*ING_SLOTS+j] = pend_q[i] && !admit[i] && !drop[i];
        if (alloc0[i]) before_next[i*ING_SLOTS+j] = alloc1[j];
        if (alloc1[i]) before_next[i*ING_SLOTS+j] = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q   <= {ING_SLOTS{1'b0}};
      own_q    <= {ING_SLOTS{1'b0}};
      before_q <= {(ING_SLOTS * ING_SLOTS) {1'b0}};
    end else begin
      pend_q   <= (pend_q & ~admit & ~drop) | alloc0 | alloc1;
      own_q    <= (own_q | admit) & ~freed;
      before_q <= before_next;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < ING_SLOTS; i = i + 1) begin
      if (alloc0[i]) tag_q[i*TAG_W+:TAG_W] <= ig_alloc_tag0;
      if (alloc1[i]) tag_q[i*TAG_W+:TAG_W] <= ig_alloc_tag1;
    end
  end

  // arrival order
  genvar k;

  head_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ig_sc_head_valid || pend_q[ig_sc_head_slot]);

  head_not_skipping :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ig_sc_head_valid || !older_pending[ig_sc_head_slot]);

  head_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ig_sc_head_valid || (ig_sc_head_tag == tag_q[ig_sc_head_slot*TAG_W+:TAG_W]));

  // ownership, and no slot freed while its codeword is pending or owned
  generate
    for (k = 0; k < ING_SLOTS; k = k + 1) begin : g_slot
      slot_busy_exactly :
      assert property (@(posedge clk) disable iff (!rst_n)
          ig_slot_free[k] == !(pend_q[k] || own_q[k]));

      slot_single_owner :
      assert property (@(posedge clk) disable iff (!rst_n) !(pend_q[k] && own_q[k]));

      slot_tag_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(pend_q[k] || own_q[k]) || (ig_slot_tags[k*TAG_W+:TAG_W] == tag_q[k*TAG_W+:TAG_W]));
    end
  endgenerate

endmodule

bind nh_ig_slots nh_ig_slots_sva #(
    .ZMAX(ZMAX)
) u_nh_ig_slots_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .ig_alloc_valid     (ig_alloc_valid),
    .ig_alloc_slot0     (ig_alloc_slot0),
    .ig_alloc_slot1     (ig_alloc_slot1),
    .ig_alloc_tag0      (ig_alloc_cwd0[CWD_TAG_LSB+:TAG_W]),
    .ig_alloc_tag1      (ig_alloc_cwd1[CWD_TAG_LSB+:TAG_W]),
    .gs_tag_aborted     (gs_tag_aborted),
    .sc_ig_admit        (sc_ig_admit),
    .dc_ig_release_valid(dc_ig_release_valid),
    .dc_ig_release_slot (dc_ig_release_slot),
    .ig_slot_free       (ig_slot_free),
    .ig_sc_head_valid   (ig_sc_head_valid),
    .ig_sc_head_slot    (ig_sc_head_slot),
    .ig_sc_head_tag     (ig_sc_head_cwd[CWD_TAG_LSB+:TAG_W]),
    .ig_slot_tags       (ig_slot_tags)
);
