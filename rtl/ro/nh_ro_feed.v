// Reorder front end. It turns a taken descriptor into a record item and one
// item per page, an aborted burst into record items, and a discarded
// descriptor into a single item that only frees it. Items are built one
// cycle after their reads and wait in a short queue for the output side.
module nh_ro_feed #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    sel_valid,
    sel_desc,
    sel_pages,
    take_valid,
    discard_valid,
    discard_desc,
    discard_take,
    arec_valid,
    arec_take,
    arec_onu,
    arec_burst,
    arec_index,
    arec_cause,
    arec_cslot,
    arec_last,
    arec_tag,
    rec_rd_valid,
    rec_rd_desc,
    rec_rd_tag,
    rec_rd_index,
    rec_rd_onu,
    rec_rd_burst,
    rec_rd_cslot,
    rec_rd_last,
    rec_rd_info,
    rec_rd_iters,
    rec_rd_failed,
    rec_rd_corr,
    map_rd_valid,
    map_rd_desc,
    map_rd_page,
    map_rd_phys,
    commit_valid,
    commit_tag,
    commit_next,
    item_valid,
    item_pop,
    item_read,
    item_emit,
    item_finish,
    item_desc,
    item_phys,
    item_beats,
    item_tail,
    item_last,
    item_release,
    item_tag,
    item_record
);

  `include "nh_defs.vh"

  localparam BEATS = PAGE_BITS / OUT_W;
  localparam BEAT_W = $clog2(BEATS) + 1;
  localparam TAIL_W = $clog2(OUT_W);
  localparam PBIT_W = $clog2(PAGE_BITS);
  localparam QUEUE_DEPTH = 4;
  localparam QLEVEL_W = $clog2(QUEUE_DEPTH) + 1;
  localparam ITEM_W = 3 + DESC_W + PAGE_W + BEAT_W + TAIL_W + 2 + TAG_W + OUT_W;

  localparam FEED_IDLE = 2'd0;
  localparam FEED_PAGES = 2'd1;
  localparam FEED_ABORT = 2'd2;

  localparam OP_RECORD = 2'd0;
  localparam OP_PAGE = 2'd1;
  localparam OP_ABORTED = 2'd2;
  localparam OP_DISCARD = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire sel_valid;
  input wire [DESC_W-1:0] sel_desc;
  input wire [CWPAGE_W:0] sel_pages;
  output wire take_valid;
  input wire discard_valid;
  input wire [DESC_W-1:0] discard_desc;
  output wire discard_take;
  input wire arec_valid;
  output wire arec_take;
  input wire [ONU_W-1:0] arec_onu;
  input wire [BURST_W-1:0] arec_burst;
  input wire [IDX_W-1:0] arec_index;
  input wire [CAUSE_W-1:0] arec_cause;
  input wire [CSLOT_W-1:0] arec_cslot;
  input wire arec_last;
  input wire [TAG_W-1:0] arec_tag;
  output wire rec_rd_valid;
  output wire [DESC_W-1:0] rec_rd_desc;
  input wire [TAG_W-1:0] rec_rd_tag;
  input wire [IDX_W-1:0] rec_rd_index;
  input wire [ONU_W-1:0] rec_rd_onu;
  input wire [BURST_W-1:0] rec_rd_burst;
  input wire [CSLOT_W-1:0] rec_rd_cslot;
  input wire rec_rd_last;
  input wire [CW_W-1:0] rec_rd_info;
  input wire [ITER_W-1:0] rec_rd_iters;
  input wire rec_rd_failed;
  input wire [CW_W-1:0] rec_rd_corr;
  output wire map_rd_valid;
  output wire [DESC_W-1:0] map_rd_desc;
  output wire [CWPAGE_W-1:0] map_rd_page;
  input wire [PAGE_W-1:0] map_rd_phys;
  output wire commit_valid;
  output wire [TAG_W-1:0] commit_tag;
  output wire [IDX_W-1:0] commit_next;
  output wire item_valid;
  input wire item_pop;
  output wire item_read;
  output wire item_emit;
  output wire item_finish;
  output wire [DESC_W-1:0] item_desc;
  output wire [PAGE_W-1:0] item_phys;
  output wire [BEAT_W-1:0] item_beats;
  output wire [TAIL_W-1:0] item_tail;
  output wire item_last;
  output wire item_release;
  output wire [TAG_W-1:0] item_tag;
  output wire [OUT_W-1:0] item_record;

  reg [1:0] mode_q;
  reg [DESC_W-1:0] cur_desc_q;
  reg [CWPAGE_W-1:0] cur_page_q;
  reg [CWPAGE_W-1:0] cur_final_q;

  reg f1_valid_q;
  reg [1:0] f1_op_q;
  reg [DESC_W-1:0] f1_desc_q;
  reg f1_final_q;
  reg [ONU_W-1:0] f1_onu_q;
  reg [BURST_W-1:0] f1_burst_q;
  reg [IDX_W-1:0] f1_index_q;
  reg [CAUSE_W-1:0] f1_cause_q;
  reg [CSLOT_W-1:0] f1_cslot_q;
  reg [TAG_W-1:0] f1_tag_q;
  reg [PBIT_W-1:0] info_q;

  wire [QLEVEL_W-1:0] queue_level;
  wire queue_empty;
  // the credit keeps the queue from filling, the bound checker reads this
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // one operation per cycle while the queue has room for its item
  wire credit = ({1'b0, queue_level} + f1_valid_q) < QUEUE_DEPTH;

  wire op_page = credit && (mode_q == FEED_PAGES);
  wire op_aborted = credit && arec_valid &&
                    ((mode_q == FEED_ABORT) || ((mode_q == FEED_IDLE) && !discard_valid));
  wire op_discard = credit && (mode_q == FEED_IDLE) && discard_valid;
  wire op_record = credit && (mode_q == FEED_IDLE) && !discard_valid && !arec_valid && sel_valid;

  assign take_valid = op_record;
  assign discard_take = op_discard;
  assign arec_take = op_aborted;
  assign rec_rd_valid = op_record;
  assign rec_rd_desc = sel_desc;
  assign map_rd_valid = op_page;
  assign map_rd_desc = cur_desc_q;
  assign map_rd_page = cur_page_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= FEED_IDLE;
      cur_desc_q <= {DESC_W{1'b0}};
      cur_page_q <= {CWPAGE_W{1'b0}};
      cur_final_q <= {CWPAGE_W{1'b0}};
    end else begin
      case (mode_q)
        FEED_IDLE: begin
          if (op_aborted && !arec_last) begin
            mode_q <= FEED_ABORT;
          end else if (op_record && (sel_pages != 0)) begin
            mode_q <= FEED_PAGES;
            cur_desc_q <= sel_desc;
            cur_page_q <= {CWPAGE_W{1'b0}};
            cur_final_q <= sel_pages[CWPAGE_W-1:0] - 1'b1;
          end
        end

        FEED_PAGES: begin
          if (op_page) begin
            cur_page_q <= cur_page_q + 1'b1;
            if (cur_page_q == cur_final_q) mode_q <= FEED_IDLE;
          end
        end

        FEED_ABORT: begin
          if (op_aborted && arec_last) mode_q <= FEED_IDLE;
        end

        default: mode_q <= FEED_IDLE;
      endcase
    end
  end

  // second stage, with the read data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid_q <= 1'b0;
      f1_op_q <= OP_RECORD;
      f1_desc_q <= {DESC_W{1'b0}};
      f1_final_q <= 1'b0;
      f1_onu_q <= {ONU_W{1'b0}};
      f1_burst_q <= {BURST_W{1'b0}};
      f1_index_q <= {IDX_W{1'b0}};
      f1_cause_q <= {CAUSE_W{1'b0}};
      f1_cslot_q <= {CSLOT_W{1'b0}};
      f1_tag_q <= {TAG_W{1'b0}};
    end else begin
      f1_valid_q <= op_record || op_page || op_aborted || op_discard;

      if (op_record) begin
        f1_op_q <= OP_RECORD;
        f1_desc_q <= sel_desc;
        f1_final_q <= (sel_pages == 0);
      end else if (op_page) begin
        f1_op_q <= OP_PAGE;
        f1_desc_q <= cur_desc_q;
        f1_final_q <= (cur_page_q == cur_final_q);
      end else if (op_aborted) begin
        f1_op_q <= OP_ABORTED;
        f1_final_q <= 1'b1;
        f1_onu_q <= arec_onu;
        f1_burst_q <= arec_burst;
        f1_index_q <= arec_index;
        f1_cause_q <= arec_cause;
        f1_cslot_q <= arec_cslot;
        f1_tag_q <= arec_tag;
      end else if (op_discard) begin
        f1_op_q <= OP_DISCARD;
        f1_desc_q <= discard_desc;
        f1_final_q <= 1'b1;
      end
    end
  end

  // packet length, kept for its pages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_q <= {PBIT_W{1'b0}};
    end else if (f1_valid_q && (f1_op_q == OP_RECORD)) begin
      info_q <= rec_rd_info[PBIT_W-1:0];
    end
  end

  wire f1_record = f1_valid_q && (f1_op_q == OP_RECORD);
  wire f1_page = f1_valid_q && (f1_op_q == OP_PAGE);
  wire f1_aborted = f1_valid_q && (f1_op_q == OP_ABORTED);

  assign commit_valid = f1_record;
  assign commit_tag   = rec_rd_tag;
  assign commit_next  = rec_rd_index + 1'b1;

  reg arec_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arec_last_q <= 1'b0;
    end else if (op_aborted) begin
      arec_last_q <= arec_last;
    end
  end

  // status record
  reg [OUT_W-1:0] record;

  always @(*) begin
    record = {OUT_W{1'b0}};
    if (f1_aborted) begin
      record[REC_ONU_LSB+:ONU_W] = f1_onu_q;
      record[REC_BURST_LSB+:BURST_W] = f1_burst_q;
      record[REC_IDX_LSB+:IDX_W] = f1_index_q;
      record[REC_ABORTED_BIT] = 1'b1;
      record[REC_CAUSE_LSB+:CAUSE_W] = f1_cause_q;
      record[REC_LAST_BIT] = arec_last_q;
      record[REC_CSLOT_BIT] = f1_cslot_q;
    end else begin
      record[REC_ONU_LSB+:ONU_W] = rec_rd_onu;
      record[REC_BURST_LSB+:BURST_W] = rec_rd_burst;
      record[REC_IDX_LSB+:IDX_W] = rec_rd_index;
      record[REC_ITERS_LSB+:ITER_W] = rec_rd_iters;
      record[REC_CORRECTED_BIT] = !rec_rd_failed && (rec_rd_corr != 0);
      record[REC_FAILED_BIT] = rec_rd_failed;
      record[REC_LAST_BIT] = rec_rd_last;
      record[REC_CSLOT_BIT] = rec_rd_cslot;
      record[REC_INFO_LSB+:CW_W] = rec_rd_info;
      record[REC_CORRBITS_LSB+:CW_W] = rec_rd_corr;
    end
  end

  // beats of a page: full pages carry BEATS, the final one what is left
  wire [PBIT_W-1:0] final_bits = info_q;
  wire final_partial = f1_final_q && (final_bits != 0);
  wire [BEAT_W-1:0] final_beats = final_bits[PBIT_W-1:TAIL_W] + (final_bits[TAIL_W-1:0] != 0);
  wire [BEAT_W-1:0] page_beats = final_partial ? final_beats : BEATS[BEAT_W-1:0];
  wire [TAIL_W-1:0] page_tail = final_partial ? final_bits[TAIL_W-1:0] : {TAIL_W{1'b0}};

  // item queue
  reg [ITEM_W-1:0] item_in;

  always @(*) begin
    item_in = {ITEM_W{1'b0}};
    if (f1_page) begin
      item_in = {
        1'b1,
        1'b1,
        f1_final_q,
        f1_desc_q,
        map_rd_phys,
        page_beats,
        page_tail,
        f1_final_q,
        1'b0,
        {TAG_W{1'b0}},
        {OUT_W{1'b0}}
      };
    end else if (f1_record) begin
      item_in = {
        1'b0,
        1'b1,
        f1_final_q,
        f1_desc_q,
        {PAGE_W{1'b0}},
        {{(BEAT_W - 1) {1'b0}}, 1'b1},
        {TAIL_W{1'b0}},
        f1_final_q,
        rec_rd_last,
        rec_rd_tag,
        record
      };
    end else if (f1_aborted) begin
      item_in = {
        1'b0,
        1'b1,
        1'b0,
        {DESC_W{1'b0}},
        {PAGE_W{1'b0}},
        {{(BEAT_W - 1) {1'b0}}, 1'b1},
        {TAIL_W{1'b0}},
        1'b1,
        arec_last_q,
        f1_tag_q,
        record
      };
    end else begin
      item_in = {
        1'b0,
        1'b0,
        1'b1,
        f1_desc_q,
        {PAGE_W{1'b0}},
        {BEAT_W{1'b0}},
        {TAIL_W{1'b0}},
        1'b0,
        1'b0,
        {TAG_W{1'b0}},
        {OUT_W{1'b0}}
      };
    end
  end

  wire [ITEM_W-1:0] item_out;

  nh_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (f1_valid_q),
      .push_data(item_in),
      .full     (queue_full),
      .pop      (item_pop),
      .pop_data (item_out),
      .empty    (queue_empty),
      .level    (queue_level)
  );

  assign item_valid = !queue_empty;
  assign {item_read, item_emit, item_finish, item_desc, item_phys, item_beats, item_tail, item_last,
          item_release, item_tag, item_record} = item_out;

endmodule
