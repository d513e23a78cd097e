// Aborted records of reorder. Aborted tags wait in a pending map until no
// ingest slot and no descriptor of the tag still waits for the decoder, and
// then one aborted record is offered for every index from the burst's next
// undelivered one up to its count. The next index of every tag is written
// when a normal record is committed to the output.
module nh_ro_abort #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    gs_abort_valid,
    gs_abort_tag,
    gs_tag_aborted,
    ig_slot_busy,
    ig_slot_tags,
    desc_wait,
    desc_tags,
    alloc_valid,
    alloc_tag,
    alloc_valid_s1,
    alloc_tag_s1,
    commit_valid,
    commit_tag,
    commit_next,
    release_valid,
    release_tag,
    ro_gs_rd_tag,
    gs_ro_rd_onu,
    gs_ro_rd_burst,
    gs_ro_rd_count,
    gs_ro_rd_cause,
    gs_ro_rd_cslot,
    arec_valid,
    arec_take,
    arec_onu,
    arec_burst,
    arec_index,
    arec_cause,
    arec_cslot,
    arec_last,
    arec_tag
);

  `include "nh_defs.vh"

  localparam EMIT_IDLE = 2'd0;
  localparam EMIT_WAIT = 2'd1;
  localparam EMIT_RUN = 2'd2;
  localparam SETTLE = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire gs_abort_valid;
  input wire [TAG_W-1:0] gs_abort_tag;
  input wire [BT_DEPTH-1:0] gs_tag_aborted;
  input wire [ING_SLOTS-1:0] ig_slot_busy;
  input wire [ING_SLOTS*TAG_W-1:0] ig_slot_tags;
  input wire [RO_DESC-1:0] desc_wait;
  input wire [RO_DESC*TAG_W-1:0] desc_tags;
  input wire alloc_valid;
  input wire [TAG_W-1:0] alloc_tag;
  input wire alloc_valid_s1;
  input wire [TAG_W-1:0] alloc_tag_s1;
  input wire commit_valid;
  input wire [TAG_W-1:0] commit_tag;
  input wire [IDX_W-1:0] commit_next;
  input wire release_valid;
  input wire [TAG_W-1:0] release_tag;
  output wire [TAG_W-1:0] ro_gs_rd_tag;
  input wire [ONU_W-1:0] gs_ro_rd_onu;
  input wire [BURST_W-1:0] gs_ro_rd_burst;
  input wire [IDX_W-1:0] gs_ro_rd_count;
  input wire [CAUSE_W-1:0] gs_ro_rd_cause;
  input wire [CSLOT_W-1:0] gs_ro_rd_cslot;
  output wire arec_valid;
  input wire arec_take;
  output wire [ONU_W-1:0] arec_onu;
  output wire [BURST_W-1:0] arec_burst;
  output wire [IDX_W-1:0] arec_index;
  output wire [CAUSE_W-1:0] arec_cause;
  output wire [CSLOT_W-1:0] arec_cslot;
  output wire arec_last;
  output wire [TAG_W-1:0] arec_tag;

  reg [1:0] emit_state_q;
  reg [TAG_W-1:0] emit_tag_q;
  reg [1:0] emit_settle_q;
  reg emit_ready_q;
  reg [IDX_W-1:0] emit_index_q;
  reg [IDX_W-1:0] emit_count_q;
  reg [ONU_W-1:0] emit_onu_q;
  reg [BURST_W-1:0] emit_burst_q;
  reg [CAUSE_W-1:0] emit_cause_q;
  reg [CSLOT_W-1:0] emit_cslot_q;

  // pending aborts
  // A second abort of a tag that is already aborted is dropped, and a release
  // clears the pending bit because every record of the tag has then left.
  reg [BT_DEPTH-1:0] pend_q;
  reg first_found_q;
  reg [TAG_W-1:0] first_tag_q;

  wire release_first = release_valid && (release_tag == first_tag_q);
  wire emit_take = (emit_state_q == EMIT_IDLE) && first_found_q && !release_first;
  wire abort_new = gs_abort_valid && !gs_tag_aborted[gs_abort_tag];

  wire [BT_DEPTH-1:0] pend_set = abort_new ? ({{(BT_DEPTH - 1) {1'b0}}, 1'b1} << gs_abort_tag) :
                                             {BT_DEPTH{1'b0}};
  wire [BT_DEPTH-1:0] pend_take = emit_take ? ({{(BT_DEPTH - 1) {1'b0}}, 1'b1} << first_tag_q) :
                                              {BT_DEPTH{1'b0}};
  wire [BT_DEPTH-1:0] pend_release = release_valid ?
      ({{(BT_DEPTH - 1) {1'b0}}, 1'b1} << release_tag) : {BT_DEPTH{1'b0}};
  wire [BT_DEPTH-1:0] pend_next = (pend_q | pend_set) & ~pend_take & ~pend_release;
  wire first_found;
  wire [TAG_W-1:0] first_tag;

  nh_ro_ffs #(
      .WIDTH  (BT_DEPTH),
      .INDEX_W(TAG_W)
  ) u_first (
      .bits (pend_next),
      .found(first_found),
      .index(first_tag)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= {BT_DEPTH{1'b0}};
      first_found_q <= 1'b0;
      first_tag_q <= {TAG_W{1'b0}};
    end else begin
      pend_q <= pend_next;
      first_found_q <= first_found;
      first_tag_q <= first_tag;
    end
  end

  // next undelivered index per tag
  reg [BT_DEPTH-1:0] next_valid_q;
  wire [IDX_W-1:0] next_data;

  nh_ram_1r1w #(
      .DEPTH(BT_DEPTH),
      .WIDTH(IDX_W),
      .AW   (TAG_W)
  ) u_next_index (
      .clk  (clk),
      .re   (1'b1),
      .raddr(emit_tag_q),
      .rdata(next_data),
      .we   (commit_valid),
      .waddr(commit_tag),
      .wdata(commit_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= {BT_DEPTH{1'b0}};
    end else begin
      if (release_valid) next_valid_q[release_tag] <= 1'b0;
      if (commit_valid) next_valid_q[commit_tag] <= 1'b1;
    end
  end

  wire [IDX_W-1:0] next_index = next_valid_q[emit_tag_q] ? next_data : {IDX_W{1'b0}};

  // tag still held by ingest, an admission or the decoder
  wire [ING_SLOTS-1:0] ingest_hit;
  wire [RO_DESC-1:0] desc_hit;

  genvar i;
  generate
    for (i = 0; i < ING_SLOTS; i = i + 1) begin : g_ingest
      assign ingest_hit[i] = ig_slot_busy[i] && (ig_slot_tags[i*TAG_W+:TAG_W] == emit_tag_q);
    end
    for (i = 0; i < RO_DESC; i = i + 1) begin : g_desc
      assign desc_hit[i] = desc_wait[i] && (desc_tags[i*TAG_W+:TAG_W] == emit_tag_q);
    end
  endgenerate

  wire emit_ready = !(|ingest_hit) && !(|desc_hit) &&
                    !(alloc_valid && (alloc_tag == emit_tag_q)) &&
                    !(alloc_valid_s1 && (alloc_tag_s1 == emit_tag_q));

  // emitter
  wire emit_cancel = release_valid && (release_tag == emit_tag_q);
  wire emit_start = (emit_state_q == EMIT_WAIT) && (emit_settle_q == SETTLE) && emit_ready_q &&
                    !emit_cancel;

  assign arec_valid = (emit_state_q == EMIT_RUN);
  assign arec_last  = (emit_index_q == emit_count_q - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_state_q <= EMIT_IDLE;
      emit_tag_q <= {TAG_W{1'b0}};
      emit_settle_q <= 2'd0;
      emit_ready_q <= 1'b0;
      emit_index_q <= {IDX_W{1'b0}};
      emit_count_q <= {IDX_W{1'b0}};
      emit_onu_q <= {ONU_W{1'b0}};
      emit_burst_q <= {BURST_W{1'b0}};
      emit_cause_q <= {CAUSE_W{1'b0}};
      emit_cslot_q <= {CSLOT_W{1'b0}};
    end else begin
      emit_ready_q <= emit_ready;

      case (emit_state_q)
        EMIT_IDLE: begin
          if (emit_take) begin
            emit_state_q <= EMIT_WAIT;
            emit_tag_q <= first_tag_q;
            emit_settle_q <= 2'd0;
          end
        end

        EMIT_WAIT: begin
          if (emit_settle_q != SETTLE) emit_settle_q <= emit_settle_q + 1'b1;
          if (emit_cancel) begin
            emit_state_q <= EMIT_IDLE;
          end else if (emit_start) begin
            emit_state_q <= (next_index < gs_ro_rd_count) ? EMIT_RUN : EMIT_IDLE;
            emit_index_q <= next_index;
            emit_count_q <= gs_ro_rd_count;
            emit_onu_q   <= gs_ro_rd_onu;
            emit_burst_q <= gs_ro_rd_burst;
            emit_cause_q <= gs_ro_rd_cause;
            emit_cslot_q <= gs_ro_rd_cslot;
          end
        end

        EMIT_RUN: begin
          if (arec_take) begin
            if (arec_last) emit_state_q <= EMIT_IDLE;
            emit_index_q <= emit_index_q + 1'b1;
          end
        end

        default: emit_state_q <= EMIT_IDLE;
      endcase
    end
  end

  assign ro_gs_rd_tag = emit_tag_q;
  assign arec_onu = emit_onu_q;
  assign arec_burst = emit_burst_q;
  assign arec_index = emit_index_q;
  assign arec_cause = emit_cause_q;
  assign arec_cslot = emit_cslot_q;
  assign arec_tag = emit_tag_q;

endmodule
