// Per-ONU counters of corrected bits, failed codewords and delimiter misses.
// The three counters of an ONU share one word of a single-port RAM, and each
// update is a read-modify-write that holds the port for two cycles. Updates
// wait in an ordered queue, and an APB read or clear runs once every update
// queued before it has been applied, so a clear wipes exactly the earlier events.
module nh_rg_onu #(
    parameter ZMAX = 64
) (
    input  wire        clk,
    input  wire        rst_n,
    // record updates
    input  wire        rec_valid,
    input  wire [ 7:0] rec_onu,
    input  wire        rec_failed,
    input  wire [15:0] rec_corr_bits,
    // delimiter misses
    input  wire        miss_valid,
    input  wire [ 7:0] miss_onu,
    // APB read or clear
    output wire        op_ready,
    input  wire        op_valid,
    input  wire        op_clear,
    input  wire [ 7:0] op_onu,
    input  wire [ 1:0] op_field,
    output wire        rd_valid,
    output wire [31:0] rd_data
);

  `include "nh_defs.vh"

  localparam ONU_N = 1 << ONU_W;
  localparam CNT_W = 32;
  localparam CORR_W = 16;
  localparam ONU_WORD_W = 3 * CNT_W;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  // counter word fields, in the order of the register map
  localparam FIELD_CORR = 2'd0;
  localparam FIELD_FAILED = 2'd1;

  // update queue
  localparam QUEUE_N = 16;
  localparam QPTR_W = 4;
  localparam QLVL_W = QPTR_W + 1;
  localparam ENTRY_W = ONU_W + CORR_W + 2;

  // engine operations
  localparam OP_UPDATE = 2'd0;
  localparam OP_CLEAR = 2'd1;
  localparam OP_READ = 2'd2;

  // event register
  reg rec_valid_s1;
  reg [ONU_W-1:0] rec_onu_s1;
  reg rec_failed_s1;
  reg [CORR_W-1:0] rec_corr_s1;
  reg miss_valid_s1;
  reg [ONU_W-1:0] miss_onu_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_s1  <= 1'b0;
      miss_valid_s1 <= 1'b0;
    end else begin
      rec_valid_s1  <= rec_valid && (rec_failed || (rec_corr_bits != {CORR_W{1'b0}}));
      miss_valid_s1 <= miss_valid;
    end
  end

  always @(posedge clk) begin
    rec_onu_s1 <= rec_onu;
    rec_failed_s1 <= rec_failed;
    rec_corr_s1 <= rec_failed ? {CORR_W{1'b0}} : rec_corr_bits;
    miss_onu_s1 <= miss_onu;
  end

  // queue entries
  // A miss of the record's own ONU rides in the record's entry, so at most
  // two entries are pushed per cycle.
  wire miss_merged = rec_valid_s1 && miss_valid_s1 && (miss_onu_s1 == rec_onu_s1);
  wire miss_alone = miss_valid_s1 && !miss_merged;

  wire [ENTRY_W-1:0] rec_entry = {rec_onu_s1, rec_corr_s1, rec_failed_s1, miss_merged};
  wire [ENTRY_W-1:0] miss_entry = {miss_onu_s1, {CORR_W{1'b0}}, 1'b0, 1'b1};

  wire [1:0] push_count = {1'b0, rec_valid_s1} + {1'b0, miss_alone};
  wire [ENTRY_W-1:0] push_first = rec_valid_s1 ? rec_entry : miss_entry;

  reg [ENTRY_W-1:0] queue_q[0:QUEUE_N-1];
  reg [QPTR_W-1:0] queue_wr_q;
  reg [QPTR_W-1:0] queue_rd_q;
  reg [QLVL_W-1:0] queue_level_q;

  wire queue_pop;
  wire [QLVL_W-1:0] queue_room = QUEUE_N[QLVL_W-1:0] - queue_level_q;
  wire queue_drop = ({3'd0, push_count} > queue_room);
  wire [1:0] push_taken = queue_drop ? queue_room[1:0] : push_count;
  wire [QLVL_W-1:0] queue_level_d = queue_level_q + {3'd0, push_taken} - {4'd0, queue_pop};

  wire [QPTR_W-1:0] queue_wr_next = queue_wr_q + 1'b1;

  always @(posedge clk) begin
    if (push_taken != 2'd0) queue_q[queue_wr_q] <= push_first;
    if (push_taken == 2'd2) queue_q[queue_wr_next] <= miss_entry;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q <= {QPTR_W{1'b0}};
      queue_rd_q <= {QPTR_W{1'b0}};
      queue_level_q <= {QLVL_W{1'b0}};
    end else begin
      queue_wr_q <= queue_wr_q + {2'd0, push_taken};
      if (queue_pop) queue_rd_q <= queue_rd_q + 1'b1;
      queue_level_q <= queue_level_d;
    end
  end

  wire [ENTRY_W-1:0] head_entry = queue_q[queue_rd_q];

  // APB slot
  // The slot records how many queued entries are older than the request and
  // runs when that number reaches zero.
  reg slot_valid_q;
  reg slot_clear_q;
  reg [ONU_W-1:0] slot_onu_q;
  reg [1:0] slot_field_q;
  reg [QLVL_W-1:0] slot_ahead_q;

  reg init_q;
  reg [ONU_W-1:0] init_addr_q;
  reg busy_q;

  wire issue_slot = !init_q && !busy_q && slot_valid_q && (slot_ahead_q == {QLVL_W{1'b0}});
  wire issue_queue = !init_q && !busy_q && !issue_slot && (queue_level_q != {QLVL_W{1'b0}});
  wire issue = issue_slot || issue_queue;
  wire slot_done;

  assign queue_pop = issue_queue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
      slot_ahead_q <= {QLVL_W{1'b0}};
    end else if (op_valid && op_ready) begin
      slot_valid_q <= 1'b1;
      slot_ahead_q <= queue_level_d;
    end else begin
      if (slot_done) slot_valid_q <= 1'b0;
      if (slot_valid_q && queue_pop) slot_ahead_q <= slot_ahead_q - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (op_valid && op_ready) begin
      slot_clear_q <= op_clear;
      slot_onu_q   <= op_onu;
      slot_field_q <= op_field;
    end
  end

  // The RAM is not reset, so it is swept to zero after reset before any access.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= 1'b1;
      init_addr_q <= {ONU_W{1'b0}};
    end else if (init_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == ONU_N[ONU_W-1:0] - 1'b1) init_q <= 1'b0;
    end
  end

  // read stage
  reg [1:0] op_kind_s1;
  reg [ONU_W-1:0] op_onu_s1;
  reg [1:0] op_field_s1;
  reg [CORR_W-1:0] op_corr_s1;
  reg op_failed_s1;
  reg op_miss_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue_slot) begin
      op_kind_s1 <= slot_clear_q ? OP_CLEAR : OP_READ;
      op_onu_s1 <= slot_onu_q;
      op_field_s1 <= slot_field_q;
      op_corr_s1 <= {CORR_W{1'b0}};
      op_failed_s1 <= 1'b0;
      op_miss_s1 <= 1'b0;
    end else if (issue_queue) begin
      op_kind_s1 <= OP_UPDATE;
      {op_onu_s1, op_corr_s1, op_failed_s1, op_miss_s1} <= head_entry;
      op_field_s1 <= FIELD_CORR;
    end
  end

  // modify and write back
  wire [ONU_WORD_W-1:0] ram_rdata;
  wire [CNT_W-1:0] old_corr = ram_rdata[0+:CNT_W];
  wire [CNT_W-1:0] old_failed = ram_rdata[CNT_W+:CNT_W];
  wire [CNT_W-1:0] old_miss = ram_rdata[2*CNT_W+:CNT_W];

  wire [CNT_W:0] corr_sum = {1'b0, old_corr} + {{(CNT_W + 1 - CORR_W) {1'b0}}, op_corr_s1};
  wire [CNT_W-1:0] corr_sat = corr_sum[CNT_W] ? CNT_MAX : corr_sum[CNT_W-1:0];
  wire [CNT_W-1:0] failed_sat = (op_failed_s1 && (old_failed != CNT_MAX)) ? old_failed + 1'b1 : old_failed;
  wire [CNT_W-1:0] miss_sat = (op_miss_s1 && (old_miss != CNT_MAX)) ? old_miss + 1'b1 : old_miss;

  reg [ONU_WORD_W-1:0] new_word;

  always @(*) begin
    new_word = {miss_sat, failed_sat, corr_sat};
    if (op_kind_s1 == OP_CLEAR) begin
      new_word = ram_rdata;
      case (op_field_s1)
        FIELD_CORR: new_word[0+:CNT_W] = {CNT_W{1'b0}};
        FIELD_FAILED: new_word[CNT_W+:CNT_W] = {CNT_W{1'b0}};
        default: new_word[2*CNT_W+:CNT_W] = {CNT_W{1'b0}};  // miss
      endcase
    end
  end

  wire write_back = busy_q && (op_kind_s1 != OP_READ);

  assign slot_done = busy_q && (op_kind_s1 != OP_UPDATE);

  // counter RAM
  wire ram_ce = init_q || issue || write_back;
  wire ram_we = init_q || write_back;
  wire [ONU_W-1:0] ram_addr = init_q ? init_addr_q :
      issue_slot ? slot_onu_q :
      issue_queue ? head_entry[ENTRY_W-1-:ONU_W] : op_onu_s1;
  wire [ONU_WORD_W-1:0] ram_wdata = init_q ? {ONU_WORD_W{1'b0}} : new_word;

  nh_ram_sp #(
      .DEPTH(ONU_N),
      .WIDTH(ONU_WORD_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // read answer
  reg rd_valid_q;
  reg [CNT_W-1:0] rd_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= busy_q && (op_kind_s1 == OP_READ);
    end
  end

  always @(posedge clk) begin
    case (op_field_s1)
      FIELD_CORR: rd_data_q <= old_corr;
      FIELD_FAILED: rd_data_q <= old_failed;
      default: rd_data_q <= old_miss;  // miss
    endcase
  end

  assign op_ready = !slot_valid_q && !init_q;
  assign rd_valid = rd_valid_q;
  assign rd_data  = rd_data_q;

endmodule
