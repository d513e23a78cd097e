// Slot states, descriptors and the order in which complete codewords are
// offered to the scheduler. A slot goes from free to filling when the cut
// takes it, to waiting when its last tile is written, to admitted on
// sc_ig_admit and back to free on dc_ig_release. An age matrix set at
// allocation picks the oldest waiting slot, so aborts can free any slot.
module nh_ig_slots #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    ig_alloc_valid,
    ig_alloc_slot0,
    ig_alloc_slot1,
    ig_alloc_cwd0,
    ig_alloc_cwd1,
    ig_done_valid,
    ig_done_slot,
    gs_tag_aborted,
    sc_ig_admit,
    dc_ig_release_valid,
    dc_ig_release_slot,
    ig_slot_free,
    ig_slot_state,
    ig_slot_cwd,
    ig_sc_head_valid,
    ig_sc_head_slot,
    ig_sc_head_cwd,
    ig_sc_level,
    ig_slot_busy,
    ig_slot_tags
);

  `include "nh_defs.vh"

  localparam STATE_W = 2;
  localparam DONE_PORTS = 2;
  localparam [STATE_W-1:0] SLOT_FREE = 2'd0;
  localparam [STATE_W-1:0] SLOT_FILL = 2'd1;
  localparam [STATE_W-1:0] SLOT_WAIT = 2'd2;
  localparam [STATE_W-1:0] SLOT_ADMIT = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [1:0] ig_alloc_valid;
  input wire [ISLOT_W-1:0] ig_alloc_slot0;
  input wire [ISLOT_W-1:0] ig_alloc_slot1;
  input wire [CWD_W-1:0] ig_alloc_cwd0;
  input wire [CWD_W-1:0] ig_alloc_cwd1;
  input wire [DONE_PORTS-1:0] ig_done_valid;
  input wire [DONE_PORTS*ISLOT_W-1:0] ig_done_slot;
  input wire [BT_DEPTH-1:0] gs_tag_aborted;
  input wire sc_ig_admit;
  input wire dc_ig_release_valid;
  input wire [ISLOT_W-1:0] dc_ig_release_slot;
  output wire [ING_SLOTS-1:0] ig_slot_free;
  output wire [ING_SLOTS*STATE_W-1:0] ig_slot_state;
  output wire [ING_SLOTS*CWD_W-1:0] ig_slot_cwd;
  output wire ig_sc_head_valid;
  output reg [ISLOT_W-1:0] ig_sc_head_slot;
  output reg [CWD_W-1:0] ig_sc_head_cwd;
  output reg [LEVEL_W-1:0] ig_sc_level;
  output wire [ING_SLOTS-1:0] ig_slot_busy;
  output wire [ING_SLOTS*TAG_W-1:0] ig_slot_tags;

  integer i;
  integer j;
  integer d;
  genvar k;

  reg [STATE_W-1:0] state_q[0:ING_SLOTS-1];
  reg [CWD_W-1:0] cwd_q[0:ING_SLOTS-1];

  // older_q[i*ING_SLOTS+j] is set when slot i was taken before slot j
  reg [ING_SLOTS*ING_SLOTS-1:0] older_q;

  // Codewords are offered in arrival order. A waiting slot behind an older one
  // that is still filling must wait too, because a burst's codewords have to
  // reach reorder in index order for its pool to stay deadlock free.
  reg [ING_SLOTS-1:0] waiting;
  reg [ING_SLOTS-1:0] pending;
  reg [ING_SLOTS-1:0] head_onehot;
  reg head_blocked;

  always @* begin
    for (i = 0; i < ING_SLOTS; i = i + 1) begin
      waiting[i] = state_q[i] == SLOT_WAIT;
      pending[i] = state_q[i] == SLOT_FILL || state_q[i] == SLOT_WAIT;
    end
    for (i = 0; i < ING_SLOTS; i = i + 1) begin
      head_blocked = 1'b0;
      for (j = 0; j < ING_SLOTS; j = j + 1) begin
        if (pending[j] && older_q[j*ING_SLOTS+i]) head_blocked = 1'b1;
      end
      head_onehot[i] = waiting[i] && !head_blocked;
    end
    ig_sc_head_slot = {ISLOT_W{1'b0}};
    ig_sc_head_cwd  = {CWD_W{1'b0}};
    for (i = 0; i < ING_SLOTS; i = i + 1) begin
      if (head_onehot[i]) begin
        ig_sc_head_slot = i[ISLOT_W-1:0];
        ig_sc_head_cwd  = cwd_q[i];
      end
    end
  end

  assign ig_sc_head_valid = |head_onehot;

  // next state per slot
  reg [ING_SLOTS-1:0] take;
  reg [ING_SLOTS-1:0] done;
  reg [ING_SLOTS-1:0] admit;
  reg [ING_SLOTS-1:0] freed;
  reg [ING_SLOTS-1:0] dropped;
  reg [ING_SLOTS-1:0] busy;

  always @* begin
    for (i = 0; i < ING_SLOTS; i = i + 1) begin
      take[i] = (ig_alloc_valid[0] && ig_alloc_slot0 == i[ISLOT_W-1:0]) ||
          (ig_alloc_valid[1] && ig_alloc_slot1 == i[ISLOT_W-1:0]);
      done[i] = 1'b0;
      for (d = 0; d < DONE_PORTS; d = d + 1) begin
        if (ig_done_valid[d] && ig_done_slot[d*ISLOT_W+:ISLOT_W] == i[ISLOT_W-1:0]) done[i] = 1'b1;
      end
      admit[i] = sc_ig_admit && head_onehot[i];
      freed[i] = dc_ig_release_valid && dc_ig_release_slot == i[ISLOT_W-1:0];
      busy[i] = state_q[i] != SLOT_FREE;
      // admission wins over an abort in the same cycle
      dropped[i] = (state_q[i] == SLOT_FILL || state_q[i] == SLOT_WAIT) &&
          gs_tag_aborted[cwd_q[i][CWD_TAG_LSB+:TAG_W]] && !admit[i];
    end
  end

  // a new slot is younger than every busy slot
  reg [ING_SLOTS*ING_SLOTS-1:0] older_next;

  always @* begin
    older_next = older_q;
    for (i = 0; i < ING_SLOTS; i = i + 1) begin
      for (j = 0; j < ING_SLOTS; j = j + 1) begin
        if (take[j] && i != j) older_next[i*ING_SLOTS+j] = busy[i];
        if (take[i]) older_next[i*ING_SLOTS+j] = 1'b0;
      end
    end
    if (ig_alloc_valid == 2'b11) begin
      older_next[ig_alloc_slot0*ING_SLOTS+ig_alloc_slot1] = 1'b1;
      older_next[ig_alloc_slot1*ING_SLOTS+ig_alloc_slot0] = 1'b0;
    end
  end

  generate
    for (k = 0; k < ING_SLOTS; k = k + 1) begin : g_state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) state_q[k] <= SLOT_FREE;
        else begin
          case (state_q[k])
            SLOT_FREE: if (take[k]) state_q[k] <= SLOT_FILL;
            SLOT_FILL:
            if (dropped[k]) state_q[k] <= SLOT_FREE;
            else if (done[k]) state_q[k] <= SLOT_WAIT;
            SLOT_WAIT:
            if (admit[k]) state_q[k] <= SLOT_ADMIT;
            else if (dropped[k]) state_q[k] <= SLOT_FREE;
            default: if (freed[k]) state_q[k] <= SLOT_FREE;
          endcase
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= {(ING_SLOTS * ING_SLOTS) {1'b0}};
    end else begin
      older_q <= older_next;
    end
  end

  always @(posedge clk) begin
    if (ig_alloc_valid[0]) cwd_q[ig_alloc_slot0] <= ig_alloc_cwd0;
    if (ig_alloc_valid[1]) cwd_q[ig_alloc_slot1] <= ig_alloc_cwd1;
  end

  // level and outputs
  always @* begin
    ig_sc_level = {LEVEL_W{1'b0}};
    for (i = 0; i < ING_SLOTS; i = i + 1)
    ig_sc_level = ig_sc_level + {{(LEVEL_W - 1) {1'b0}}, busy[i]};
  end

  generate
    for (k = 0; k < ING_SLOTS; k = k + 1) begin : g_out
      assign ig_slot_free[k] = !busy[k];
      assign ig_slot_state[k*STATE_W+:STATE_W] = state_q[k];
      assign ig_slot_cwd[k*CWD_W+:CWD_W] = cwd_q[k];
      assign ig_slot_tags[k*TAG_W+:TAG_W] = busy[k] ? cwd_q[k][CWD_TAG_LSB+:TAG_W] : {TAG_W{1'b0}};
    end
  endgenerate

  assign ig_slot_busy = busy;

endmodule
