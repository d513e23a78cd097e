// Reorder output side. Items leave the queue in order. A page item reads the
// page memory, whose read port is its own, and its data lands one cycle later
// in one of two page buffers, from which beats go out one per cycle through a
// skid register to the AXI4-Stream port.
module nh_ro_out #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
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
    item_record,
    page_rd_valid,
    page_rd_phys,
    page_rd_data,
    finish_valid,
    finish_desc,
    out_tvalid,
    out_tready,
    out_tdata,
    out_tkeep,
    out_tlast,
    out_tuser,
    ro_gs_release_valid,
    ro_gs_release_tag,
    ro_rg_rec_valid,
    ro_rg_rec
);

  `include "nh_defs.vh"

  localparam BEATS = PAGE_BITS / OUT_W;
  localparam BEAT_W = $clog2(BEATS) + 1;
  localparam TAIL_W = $clog2(OUT_W);
  localparam BUFS = 2;

  input wire clk;
  input wire rst_n;
  input wire item_valid;
  output wire item_pop;
  input wire item_read;
  input wire item_emit;
  input wire item_finish;
  input wire [DESC_W-1:0] item_desc;
  input wire [PAGE_W-1:0] item_phys;
  input wire [BEAT_W-1:0] item_beats;
  input wire [TAIL_W-1:0] item_tail;
  input wire item_last;
  input wire item_release;
  input wire [TAG_W-1:0] item_tag;
  input wire [OUT_W-1:0] item_record;
  output wire page_rd_valid;
  output wire [PAGE_W-1:0] page_rd_phys;
  input wire [PAGE_BITS-1:0] page_rd_data;
  output wire finish_valid;
  output wire [DESC_W-1:0] finish_desc;
  output wire out_tvalid;
  input wire out_tready;
  output wire [OUT_W-1:0] out_tdata;
  output wire [KEEP_W-1:0] out_tkeep;
  output wire out_tlast;
  output wire out_tuser;
  output wire ro_gs_release_valid;
  output wire [TAG_W-1:0] ro_gs_release_tag;
  output wire ro_rg_rec_valid;
  output wire [OUT_W-1:0] ro_rg_rec;

  // flight stage, one cycle of page memory latency
  reg fl_valid_q;
  reg fl_read_q;
  reg [BEAT_W-1:0] fl_beats_q;
  reg [TAIL_W-1:0] fl_tail_q;
  reg fl_last_q;
  reg fl_release_q;
  reg [TAG_W-1:0] fl_tag_q;
  reg [OUT_W-1:0] fl_record_q;

  // page buffers
  reg [PAGE_BITS-1:0] buf_data_q[0:BUFS-1];
  reg [BEAT_W-1:0] buf_beats_q[0:BUFS-1];
  reg [TAIL_W-1:0] buf_tail_q[0:BUFS-1];
  reg [BUFS-1:0] buf_last_q;
  reg [BUFS-1:0] buf_user_q;
  reg [BUFS-1:0] buf_release_q;
  reg [TAG_W-1:0] buf_tag_q[0:BUFS-1];
  reg buf_wr_q;
  reg buf_rd_q;
  reg [1:0] buf_count_q;
  reg [BEAT_W-1:0] beat_q;

  // output register and skid
  reg out_valid_q;
  reg [OUT_W-1:0] out_data_q;
  reg [KEEP_W-1:0] out_keep_q;
  reg out_last_q;
  reg out_user_q;
  reg out_release_q;
  reg [TAG_W-1:0] out_tag_q;
  reg skid_valid_q;
  reg [OUT_W-1:0] skid_data_q;
  reg [KEEP_W-1:0] skid_keep_q;
  reg skid_last_q;
  reg skid_user_q;
  reg skid_release_q;
  reg [TAG_W-1:0] skid_tag_q;

  // beat of the head buffer
  wire head_valid = (buf_count_q != 2'd0);
  wire beat_push = head_valid && !skid_valid_q;
  wire head_final = (beat_q == buf_beats_q[buf_rd_q] - 1'b1);
  wire head_done = beat_push && head_final;

  // issue while the buffers can take the item one cycle later
  wire [2:0] held = {1'b0, buf_count_q} + {2'b00, fl_valid_q};
  wire room = (held < BUFS) || ((held == BUFS) && head_done);
  wire issue = item_valid && (!item_emit || room);

  assign item_pop = issue;
  assign page_rd_valid = issue && item_read;
  assign page_rd_phys = item_phys;
  assign finish_valid = issue && item_finish;
  assign finish_desc = item_desc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_valid_q <= 1'b0;
      fl_read_q <= 1'b0;
      fl_beats_q <= {BEAT_W{1'b0}};
      fl_tail_q <= {TAIL_W{1'b0}};
      fl_last_q <= 1'b0;
      fl_release_q <= 1'b0;
      fl_tag_q <= {TAG_W{1'b0}};
    end else begin
      fl_valid_q <= issue && item_emit;
      if (issue && item_emit) begin
        fl_read_q <= item_read;
        fl_beats_q <= item_beats;
        fl_tail_q <= item_tail;
        fl_last_q <= item_last;
        fl_release_q <= item_release;
        fl_tag_q <= item_tag;
      end
    end
  end

  always @(posedge clk) begin
    if (issue && item_emit && !item_read) fl_record_q <= item_record;
  end

  // buffer write from the flight stage
  wire [PAGE_BITS-1:0] fl_data = fl_read_q ? page_rd_data :
                                             {{(PAGE_BITS - OUT_W) {1'b0}}, fl_record_q};

  always @(posedge clk) begin
    if (fl_valid_q) buf_data_q[buf_wr_q] <= fl_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_q <= 1'b0;
      buf_rd_q <= 1'b0;
      buf_count_q <= 2'd0;
      beat_q <= {BEAT_W{1'b0}};
      buf_last_q <= {BUFS{1'b0}};
      buf_user_q <= {BUFS{1'b0}};
      buf_release_q <= {BUFS{1'b0}};
      buf_beats_q[0] <= {BEAT_W{1'b0}};
      buf_beats_q[1] <= {BEAT_W{1'b0}};
      buf_tail_q[0] <= {TAIL_W{1'b0}};
      buf_tail_q[1] <= {TAIL_W{1'b0}};
      buf_tag_q[0] <= {TAG_W{1'b0}};
      buf_tag_q[1] <= {TAG_W{1'b0}};
    end else begin
      if (fl_valid_q) begin
        buf_beats_q[buf_wr_q] <= fl_beats_q;
        buf_tail_q[buf_wr_q] <= fl_tail_q;
        buf_last_q[buf_wr_q] <= fl_last_q;
        buf_user_q[buf_wr_q] <= !fl_read_q;
        buf_release_q[buf_wr_q] <= fl_release_q;
        buf_tag_q[buf_wr_q] <= fl_tag_q;
        buf_wr_q <= !buf_wr_q;
      end
      if (head_done) buf_rd_q <= !buf_rd_q;
      buf_count_q <= buf_count_q + {1'b0, fl_valid_q} - {1'b0, head_done};
      if (beat_push) beat_q <= head_final ? {BEAT_W{1'b0}} : beat_q + 1'b1;
    end
  end

  // beat contents, the final beat of a packet is cut to its tail
  wire [PAGE_BITS-1:0] head_data = buf_data_q[buf_rd_q];
  wire [TAIL_W-1:0] head_tail = buf_tail_q[buf_rd_q];
  wire head_cut = head_final && (head_tail != 0);
  wire [OUT_W-1:0] beat_raw = head_data[beat_q*OUT_W+:OUT_W];
  reg [OUT_W-1:0] beat_mask;
  reg [KEEP_W-1:0] beat_keep;
  integer b;

  always @(*) begin
    for (b = 0; b < OUT_W; b = b + 1) begin
      beat_mask[b] = !head_cut || (b < head_tail);
    end
    for (b = 0; b < KEEP_W; b = b + 1) begin
      beat_keep[b] = !head_cut || (8 * b < head_tail);
    end
  end

  wire [OUT_W-1:0] beat_data = beat_raw & beat_mask;
  wire beat_last = head_final && buf_last_q[buf_rd_q];
  wire beat_user = buf_user_q[buf_rd_q];
  wire beat_release = buf_release_q[buf_rd_q];
  wire [TAG_W-1:0] beat_tag = buf_tag_q[buf_rd_q];

  // output register with a skid entry, so the inside sees a registered ready
  wire out_fire = out_valid_q && out_tready;
  wire out_load = !out_valid_q || out_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_last_q <= 1'b0;
      out_user_q <= 1'b0;
      out_release_q <= 1'b0;
      out_tag_q <= {TAG_W{1'b0}};
      skid_valid_q <= 1'b0;
      skid_last_q <= 1'b0;
      skid_user_q <= 1'b0;
      skid_release_q <= 1'b0;
      skid_tag_q <= {TAG_W{1'b0}};
    end else if (out_load) begin
      if (skid_valid_q) begin
        out_valid_q <= 1'b1;
        out_last_q <= skid_last_q;
        out_user_q <= skid_user_q;
        out_release_q <= skid_release_q;
        out_tag_q <= skid_tag_q;
        skid_valid_q <= 1'b0;
      end else begin
        out_valid_q <= beat_push;
        out_last_q <= beat_last;
        out_user_q <= beat_user;
        out_release_q <= beat_release;
        out_tag_q <= beat_tag;
      end
    end else if (beat_push) begin
      skid_valid_q <= 1'b1;
      skid_last_q <= beat_last;
      skid_user_q <= beat_user;
      skid_release_q <= beat_release;
      skid_tag_q <= beat_tag;
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      out_data_q <= skid_valid_q ? skid_data_q : beat_data;
      out_keep_q <= skid_valid_q ? skid_keep_q : beat_keep;
    end else if (beat_push) begin
      skid_data_q <= beat_data;
      skid_keep_q <= beat_keep;
    end
  end

  assign out_tvalid = out_valid_q;
  assign out_tdata  = out_data_q;
  assign out_tkeep  = out_keep_q;
  assign out_tlast  = out_last_q;
  assign out_tuser  = out_user_q;

  // records to the statistics and the release of a finished burst
  reg rec_valid_q;
  reg [OUT_W-1:0] rec_q;
  reg release_valid_q;
  reg [TAG_W-1:0] release_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
      release_valid_q <= 1'b0;
      release_tag_q <= {TAG_W{1'b0}};
    end else begin
      rec_valid_q <= out_fire && out_user_q;
      release_valid_q <= out_fire && out_release_q;
      if (out_fire && out_release_q) release_tag_q <= out_tag_q;
    end
  end

  always @(posedge clk) begin
    if (out_fire && out_user_q) rec_q <= out_data_q;
  end

  assign ro_gs_release_valid = release_valid_q;
  assign ro_gs_release_tag = release_tag_q;
  assign ro_rg_rec_valid = rec_valid_q;
  assign ro_rg_rec = rec_q;

endmodule
