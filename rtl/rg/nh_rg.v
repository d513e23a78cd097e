// Registers and statistics: the APB4 slave with the control, scheduler and
// profile registers, the global counters, the interrupt and the iteration
// histogram. Local writes complete without a wait state and local reads take
// one, through a registered read mux. Code table accesses are passed on and
// wait for the code table's acknowledge. Per-ONU counter writes complete
// without a wait state and their reads take five.
module nh_rg #(
    parameter ZMAX = 64
) (
    input  wire         clk,
    input  wire         rst_n,
    // APB4
    input  wire         psel,
    input  wire         penable,
    input  wire         pwrite,
    input  wire [ 15:0] paddr,
    input  wire [ 31:0] pwdata,
    output wire [ 31:0] prdata,
    output wire         pready,
    output wire         pslverr,
    output wire         irq,
    // frame counter
    output wire [  3:0] rg_frame_next,
    output wire         rg_frame_load,
    // profiles and scheduler
    output wire [927:0] rg_prof_active,
    output wire [  5:0] rg_sc_floor,
    output wire [  5:0] rg_sc_cap,
    output wire [ 11:0] rg_sc_pool_credit,
    output wire [ 15:0] rg_sc_pool_max,
    output wire [  3:0] rg_sc_soft_mark,
    output wire [  3:0] rg_sc_high_mark,
    output wire [  5:0] rg_sc_quantum,
    input  wire [ 15:0] sc_rg_pool_level,
    // code table window
    output wire         rg_ct_req,
    output wire         rg_ct_write,
    output wire [ 11:0] rg_ct_addr,
    output wire [ 31:0] rg_ct_wdata,
    input  wire         ct_rg_ack,
    input  wire [ 31:0] ct_rg_rdata,
    input  wire         ct_rg_err,
    input  wire         ct_rg_refused,
    // status and events
    input  wire         gs_rg_reject,
    input  wire         gs_rg_synced,
    input  wire         gs_rg_load_armed,
    input  wire [  3:0] gs_rg_frame,
    input  wire [ 15:0] gs_rg_word,
    input  wire [  7:0] gs_rg_entries,
    input  wire [  3:0] ig_sc_level,
    input  wire         gs_abort_valid,
    input  wire [  2:0] gs_abort_cause,
    input  wire [  7:0] gs_abort_onu,
    input  wire         ro_rg_rec_valid,
    input  wire [127:0] ro_rg_rec
);

  `include "nh_defs.vh"

  // register map
  localparam [APB_AW-1:0] ADDR_ID = 16'h0000;
  localparam [APB_AW-1:0] ADDR_CONFIG = 16'h0004;
  localparam [APB_AW-1:0] ADDR_STATUS = 16'h0010;
  localparam [APB_AW-1:0] ADDR_FRAME_NEXT = 16'h0014;
  localparam [APB_AW-1:0] ADDR_FRAME_NOW = 16'h0018;
  localparam [APB_AW-1:0] ADDR_IRQ_STATUS = 16'h0020;
  localparam [APB_AW-1:0] ADDR_IRQ_ENABLE = 16'h0024;
  localparam [APB_AW-1:0] ADDR_CNT_REJECT = 16'h0030;
  localparam [APB_AW-1:0] ADDR_CNT_LATE = 16'h0034;
  localparam [APB_AW-1:0] ADDR_CNT_COLLISION = 16'h0038;
  localparam [APB_AW-1:0] ADDR_CNT_OVERFLOW = 16'h003C;
  localparam [APB_AW-1:0] ADDR_CNT_MISS = 16'h0040;
  localparam [APB_AW-1:0] ADDR_CNT_CT_REFUSED = 16'h0044;
  localparam [APB_AW-1:0] ADDR_SC_FLOOR = 16'h0080;
  localparam [APB_AW-1:0] ADDR_SC_CAP = 16'h0084;
  localparam [APB_AW-1:0] ADDR_SC_POOL_CREDIT = 16'h0088;
  localparam [APB_AW-1:0] ADDR_SC_POOL_MAX = 16'h008C;
  localparam [APB_AW-1:0] ADDR_SC_SOFT_MARK = 16'h0090;
  localparam [APB_AW-1:0] ADDR_SC_HIGH_MARK = 16'h0094;
  localparam [APB_AW-1:0] ADDR_SC_QUANTUM = 16'h0098;
  localparam [APB_AW-1:0] ADDR_SC_POOL_LEVEL = 16'h009C;

  // profile registers, at 0x100 + 0x20 * n + 4 * reg
  localparam [2:0] PRF_REG_DELIM_LO = 3'd0;
  localparam [2:0] PRF_REG_DELIM_HI = 3'd1;
  localparam [2:0] PRF_REG_SEARCH = 3'd2;
  localparam [2:0] PRF_REG_CUT = 3'd3;
  localparam [2:0] PRF_REG_MODE = 3'd4;
  localparam [2:0] PRF_REG_COMMIT = 3'd5;

  // register fields
  localparam [APB_DW-1:0] ID_VALUE = 32'h4E48_4643;
  localparam [7:0] CONFIG_ENTRIES = BT_DEPTH[7:0];
  localparam [3:0] CONFIG_ZLOG = ZLOG_MAX[3:0];
  localparam SEARCH_MAXERR_LSB = 8;
  localparam SEARCH_WIN_LSB = 16;
  localparam CUT_SHORT_LSB = 16;
  localparam MODE_EN_BIT = 31;
  localparam IRQ_W = 6;
  localparam CNT_W = 32;
  localparam HIST_N = 64;

  // interrupt and global counter bits
  localparam IRQ_REJECT = 0;
  localparam IRQ_LATE = 1;
  localparam IRQ_COLLISION = 2;
  localparam IRQ_OVERFLOW = 3;
  localparam IRQ_MISS = 4;
  localparam IRQ_CT_REFUSED = 5;

  // scheduler defaults
  localparam [ITER_W-1:0] SC_FLOOR_RESET = 6'd8;
  localparam [ITER_W-1:0] SC_CAP_RESET = 6'd16;
  localparam [11:0] SC_POOL_CREDIT_RESET = 12'd22;
  localparam [15:0] SC_POOL_MAX_RESET = 16'd1024;
  localparam [LEVEL_W-1:0] SC_SOFT_MARK_RESET = 4'd3;
  localparam [LEVEL_W-1:0] SC_HIGH_MARK_RESET = 4'd4;
  localparam [ITER_W-1:0] SC_QUANTUM_RESET = 6'd1;

  // address decode
  wire [APB_AW-1:0] addr_word = {paddr[APB_AW-1:2], 2'b00};

  wire sel_ct = (paddr[15:9] == 7'b0000_010);
  wire sel_prf = (paddr[15:8] == 8'h01);
  wire sel_hist = (paddr[15:8] == 8'h08);
  wire sel_onu_area = (paddr[15:12] == 4'h1);

  wire [PROFNUM_W-1:0] prf_num = paddr[7:5];
  wire [2:0] prf_reg = paddr[4:2];
  wire prf_hit = sel_prf && (prf_reg <= PRF_REG_COMMIT);
  wire [5:0] hist_bin = paddr[7:2];
  wire [ONU_W-1:0] onu_num = paddr[11:4];
  wire [1:0] onu_field = paddr[3:2];
  wire sel_onu = sel_onu_area && (onu_field != 2'd3);

  reg loc_hit;
  reg loc_ro;
  reg loc_range_err;

  always @(*) begin
    loc_hit = 1'b1;
    loc_ro = 1'b0;
    loc_range_err = 1'b0;
    case (addr_word)
      ADDR_ID, ADDR_CONFIG, ADDR_STATUS, ADDR_FRAME_NOW, ADDR_SC_POOL_LEVEL: loc_ro = 1'b1;
      ADDR_SC_FLOOR, ADDR_SC_CAP, ADDR_SC_QUANTUM:
      loc_range_err = (pwdata[ITER_W-1:0] == {ITER_W{1'b0}});
      ADDR_FRAME_NEXT, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE: ;
      ADDR_CNT_REJECT, ADDR_CNT_LATE, ADDR_CNT_COLLISION, ADDR_CNT_OVERFLOW: ;
      ADDR_CNT_MISS, ADDR_CNT_CT_REFUSED: ;
      ADDR_SC_POOL_CREDIT, ADDR_SC_POOL_MAX, ADDR_SC_SOFT_MARK, ADDR_SC_HIGH_MARK: ;
      default: loc_hit = prf_hit || sel_hist;
    endcase
  end

  wire loc_err = !loc_hit || (pwrite && (loc_ro || loc_range_err));

  // transfer control
  reg ready_q;
  reg err_q;
  reg [APB_DW-1:0] rdata_q;
  reg ct_wait_q;
  reg onu_wait_q;

  wire onu_rd_valid;
  wire [CNT_W-1:0] onu_rd_data;

  wire apb_open = psel && !ready_q;
  wire apb_access = psel && penable;
  wire apb_done = apb_access && ready_q;
  wire cls_local = !sel_ct && !sel_onu;

  wire loc_wr_go = apb_open && cls_local && pwrite;
  wire loc_rd_go = apb_open && penable && cls_local && !pwrite;
  wire ct_go = apb_open && sel_ct && !ct_wait_q;
  wire ct_done = ct_wait_q && ct_rg_ack;
  wire onu_wr_go = apb_open && sel_onu && pwrite;
  wire onu_rd_go = apb_open && penable && sel_onu && !pwrite && !onu_wait_q;

  wire wr_en = apb_done && pwrite && cls_local && !loc_err;

  reg [APB_DW-1:0] rd_mux;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      err_q <= 1'b0;
      rdata_q <= {APB_DW{1'b0}};
      ct_wait_q <= 1'b0;
      onu_wait_q <= 1'b0;
    end else begin
      ready_q <= loc_wr_go || loc_rd_go || ct_done || onu_wr_go || onu_rd_valid;
      err_q   <= ((loc_wr_go || loc_rd_go) && loc_err) || (ct_done && ct_rg_err);
      if (loc_rd_go) rdata_q <= rd_mux;
      else if (ct_done) rdata_q <= ct_rg_rdata;
      else if (onu_rd_valid) rdata_q <= onu_rd_data;
      if (ct_go) ct_wait_q <= 1'b1;
      else if (ct_done) ct_wait_q <= 1'b0;
      if (onu_rd_go) onu_wait_q <= 1'b1;
      else if (onu_rd_valid) onu_wait_q <= 1'b0;
    end
  end

  assign pready  = ready_q;
  assign pslverr = err_q;
  assign prdata  = rdata_q;

  // code table request
  reg ct_req_q;
  reg ct_write_q;
  reg [CT_AW-1:0] ct_addr_q;
  reg [APB_DW-1:0] ct_wdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_req_q <= 1'b0;
    end else begin
      ct_req_q <= ct_go;
    end
  end

  always @(posedge clk) begin
    if (ct_go) begin
      ct_write_q <= pwrite;
      ct_addr_q  <= {3'b000, paddr[8:0]};
      ct_wdata_q <= pwdata;
    end
  end

  assign rg_ct_req   = ct_req_q;
  assign rg_ct_write = ct_write_q;
  assign rg_ct_addr  = ct_addr_q;
  assign rg_ct_wdata = ct_wdata_q;

  // write strobes
  wire wr_frame_next = wr_en && (addr_word == ADDR_FRAME_NEXT);
  wire wr_irq_status = wr_en && (addr_word == ADDR_IRQ_STATUS);
  wire wr_irq_enable = wr_en && (addr_word == ADDR_IRQ_ENABLE);
  wire wr_sc_floor = wr_en && (addr_word == ADDR_SC_FLOOR);
  wire wr_sc_cap = wr_en && (addr_word == ADDR_SC_CAP);
  wire wr_sc_pool_credit = wr_en && (addr_word == ADDR_SC_POOL_CREDIT);
  wire wr_sc_pool_max = wr_en && (addr_word == ADDR_SC_POOL_MAX);
  wire wr_sc_soft_mark = wr_en && (addr_word == ADDR_SC_SOFT_MARK);
  wire wr_sc_high_mark = wr_en && (addr_word == ADDR_SC_HIGH_MARK);
  wire wr_sc_quantum = wr_en && (addr_word == ADDR_SC_QUANTUM);
  wire wr_prf = wr_en && prf_hit;
  wire wr_hist = wr_en && sel_hist;

  wire [IRQ_W-1:0] wr_cnt_clear;

  assign wr_cnt_clear[IRQ_REJECT] = wr_en && (addr_word == ADDR_CNT_REJECT);
  assign wr_cnt_clear[IRQ_LATE] = wr_en && (addr_word == ADDR_CNT_LATE);
  assign wr_cnt_clear[IRQ_COLLISION] = wr_en && (addr_word == ADDR_CNT_COLLISION);
  assign wr_cnt_clear[IRQ_OVERFLOW] = wr_en && (addr_word == ADDR_CNT_OVERFLOW);
  assign wr_cnt_clear[IRQ_MISS] = wr_en && (addr_word == ADDR_CNT_MISS);
  assign wr_cnt_clear[IRQ_CT_REFUSED] = wr_en && (addr_word == ADDR_CNT_CT_REFUSED);

  // frame load
  reg [FRAME_W-1:0] frame_next_q;
  reg frame_load_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_next_q <= {FRAME_W{1'b0}};
      frame_load_q <= 1'b0;
    end else begin
      if (wr_frame_next) frame_next_q <= pwdata[FRAME_W-1:0];
      frame_load_q <= wr_frame_next;
    end
  end

  assign rg_frame_next = frame_next_q;
  assign rg_frame_load = frame_load_q;

  // events
  wire [IRQ_W-1:0] events;

  assign events[IRQ_REJECT] = gs_rg_reject;
  assign events[IRQ_LATE] = gs_abort_valid && (gs_abort_cause == CAUSE_LATE);
  assign events[IRQ_COLLISION] = gs_abort_valid && (gs_abort_cause == CAUSE_COLLISION);
  assign events[IRQ_OVERFLOW] = gs_abort_valid && (gs_abort_cause == CAUSE_OVERFLOW);
  assign events[IRQ_MISS] = gs_abort_valid && (gs_abort_cause == CAUSE_MISS);
  assign events[IRQ_CT_REFUSED] = ct_rg_refused;

  // interrupt
  // A status bit that is cleared and set in the same cycle stays set, so no
  // event is lost to a clear.
  reg [IRQ_W-1:0] irq_status_q;
  reg [IRQ_W-1:0] irq_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IRQ_W{1'b0}};
      irq_enable_q <= {IRQ_W{1'b0}};
    end else begin
      irq_status_q <= (irq_status_q & ~({IRQ_W{wr_irq_status}} & pwdata[IRQ_W-1:0])) | events;
      if (wr_irq_enable) irq_enable_q <= pwdata[IRQ_W-1:0];
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // global counters
  wire [IRQ_W*CNT_W-1:0] cnt_value;

  genvar g;

  generate
    for (g = 0; g < IRQ_W; g = g + 1) begin : g_cnt
      nh_rg_cnt u_cnt (
          .clk     (clk),
          .rst_n   (rst_n),
          .clear   (wr_cnt_clear[g]),
          .count_en(events[g]),
          .count   (cnt_value[g*CNT_W+:CNT_W])
      );
    end
  endgenerate

  // scheduler registers
  reg [ITER_W-1:0] sc_floor_q;
  reg [ITER_W-1:0] sc_cap_q;
  reg [11:0] sc_pool_credit_q;
  reg [15:0] sc_pool_max_q;
  reg [LEVEL_W-1:0] sc_soft_mark_q;
  reg [LEVEL_W-1:0] sc_high_mark_q;
  reg [ITER_W-1:0] sc_quantum_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_floor_q <= SC_FLOOR_RESET;
      sc_cap_q <= SC_CAP_RESET;
      sc_pool_credit_q <= SC_POOL_CREDIT_RESET;
      sc_pool_max_q <= SC_POOL_MAX_RESET;
      sc_soft_mark_q <= SC_SOFT_MARK_RESET;
      sc_high_mark_q <= SC_HIGH_MARK_RESET;
      sc_quantum_q <= SC_QUANTUM_RESET;
    end else begin
      if (wr_sc_floor) sc_floor_q <= pwdata[ITER_W-1:0];
      if (wr_sc_cap) sc_cap_q <= pwdata[ITER_W-1:0];
      if (wr_sc_pool_credit) sc_pool_credit_q <= pwdata[11:0];
      if (wr_sc_pool_max) sc_pool_max_q <= pwdata[15:0];
      if (wr_sc_soft_mark) sc_soft_mark_q <= pwdata[LEVEL_W-1:0];
      if (wr_sc_high_mark) sc_high_mark_q <= pwdata[LEVEL_W-1:0];
      if (wr_sc_quantum) sc_quantum_q <= pwdata[ITER_W-1:0];
    end
  end

  assign rg_sc_floor = sc_floor_q;
  assign rg_sc_cap = sc_cap_q;
  assign rg_sc_pool_credit = sc_pool_credit_q;
  assign rg_sc_pool_max = sc_pool_max_q;
  assign rg_sc_soft_mark = sc_soft_mark_q;
  assign rg_sc_high_mark = sc_high_mark_q;
  assign rg_sc_quantum = sc_quantum_q;

  // profiles
  // The shadow is kept in the layout of the active set, so a commit is a
  // plain copy of all fields in one cycle.
  wire [PROF_N*APB_DW-1:0] prf_rd_flat;

  generate
    for (g = 0; g < PROF_N; g = g + 1) begin : g_prf
      reg [PRF_W-1:0] shadow_q;
      reg [PRF_W-1:0] active_q;

      wire wr_this = wr_prf && (prf_num == g);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_q <= {PRF_W{1'b0}};
          active_q <= {PRF_W{1'b0}};
        end else if (wr_this) begin
          case (prf_reg)
            PRF_REG_DELIM_LO: shadow_q[PRF_DELIM_LSB+:32] <= pwdata;
            PRF_REG_DELIM_HI: shadow_q[PRF_DELIM_LSB+32+:32] <= pwdata;
            PRF_REG_SEARCH: begin
              shadow_q[PRF_LEN_LSB+:PRF_LEN_W] <= pwdata[0+:PRF_LEN_W];
              shadow_q[PRF_MAXERR_LSB+:PRF_LEN_W] <= pwdata[SEARCH_MAXERR_LSB+:PRF_LEN_W];
              shadow_q[PRF_WIN_LSB+:PRF_WIN_W] <= pwdata[SEARCH_WIN_LSB+:PRF_WIN_W];
            end
            PRF_REG_CUT: begin
              shadow_q[PRF_PUNC_LSB+:PRF_CUT_W]  <= pwdata[0+:PRF_CUT_W];
              shadow_q[PRF_SHORT_LSB+:PRF_CUT_W] <= pwdata[CUT_SHORT_LSB+:PRF_CUT_W];
            end
            PRF_REG_MODE: begin
              shadow_q[PRF_CSLOT_LSB] <= pwdata[0];
              shadow_q[PRF_EN_LSB] <= pwdata[MODE_EN_BIT];
            end
            default: active_q <= shadow_q;
          endcase
        end
      end

      reg [APB_DW-1:0] rd_value;

      always @(*) begin
        rd_value = {APB_DW{1'b0}};
        case (prf_reg)
          PRF_REG_DELIM_LO: rd_value = shadow_q[PRF_DELIM_LSB+:32];
          PRF_REG_DELIM_HI: rd_value = shadow_q[PRF_DELIM_LSB+32+:32];
          PRF_REG_SEARCH: begin
            rd_value[0+:PRF_LEN_W] = shadow_q[PRF_LEN_LSB+:PRF_LEN_W];
            rd_value[SEARCH_MAXERR_LSB+:PRF_LEN_W] = shadow_q[PRF_MAXERR_LSB+:PRF_LEN_W];
            rd_value[SEARCH_WIN_LSB+:PRF_WIN_W] = shadow_q[PRF_WIN_LSB+:PRF_WIN_W];
          end
          PRF_REG_CUT: begin
            rd_value[0+:PRF_CUT_W] = shadow_q[PRF_PUNC_LSB+:PRF_CUT_W];
            rd_value[CUT_SHORT_LSB+:PRF_CUT_W] = shadow_q[PRF_SHORT_LSB+:PRF_CUT_W];
          end
          PRF_REG_MODE: begin
            rd_value[0] = shadow_q[PRF_CSLOT_LSB];
            rd_value[MODE_EN_BIT] = shadow_q[PRF_EN_LSB];
          end
          default: ;
        endcase
      end

      assign prf_rd_flat[g*APB_DW+:APB_DW]  = rd_value;
      assign rg_prof_active[g*PRF_W+:PRF_W] = active_q;
    end
  endgenerate

  // record fields
  wire rec_aborted = ro_rg_rec[REC_ABORTED_BIT];
  wire rec_failed = ro_rg_rec[REC_FAILED_BIT];
  wire [ITER_W-1:0] rec_iters = ro_rg_rec[REC_ITERS_LSB+:ITER_W];
  wire [ONU_W-1:0] rec_onu = ro_rg_rec[REC_ONU_LSB+:ONU_W];
  wire [15:0] rec_corr_bits = ro_rg_rec[REC_CORRBITS_LSB+:16];
  wire rec_decoded = ro_rg_rec_valid && !rec_aborted;

  // iteration histogram
  wire [HIST_N*CNT_W-1:0] hist_value;

  generate
    for (g = 0; g < HIST_N; g = g + 1) begin : g_hist
      nh_rg_cnt u_cnt (
          .clk     (clk),
          .rst_n   (rst_n),
          .clear   (wr_hist && (hist_bin == g)),
          .count_en(rec_decoded && (rec_iters == g)),
          .count   (hist_value[g*CNT_W+:CNT_W])
      );
    end
  endgenerate

  // per-ONU counters
  nh_rg_onu #(
      .ZMAX(ZMAX)
  ) u_onu (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_valid    (rec_decoded),
      .rec_onu      (rec_onu),
      .rec_failed   (rec_failed),
      .rec_corr_bits(rec_corr_bits),
      .miss_valid   (events[IRQ_MISS]),
      .miss_onu     (gs_abort_onu),
      .op_valid     ((apb_done && pwrite && sel_onu) || onu_rd_go),
      .op_clear     (pwrite),
      .op_onu       (onu_num),
      .op_field     (onu_field),
      .rd_valid     (onu_rd_valid),
      .rd_data      (onu_rd_data)
  );

  // read mux
  always @(*) begin
    rd_mux = {APB_DW{1'b0}};
    case (addr_word)
      ADDR_ID: rd_mux = ID_VALUE;
      ADDR_CONFIG: rd_mux = {16'd0, CONFIG_ENTRIES, 4'd0, CONFIG_ZLOG};
      ADDR_STATUS:
      rd_mux = {8'd0, gs_rg_entries, 4'd0, ig_sc_level, 6'd0, gs_rg_load_armed, gs_rg_synced};
      ADDR_FRAME_NEXT: rd_mux = {28'd0, frame_next_q};
      ADDR_FRAME_NOW: rd_mux = {gs_rg_word, 12'd0, gs_rg_frame};
      ADDR_IRQ_STATUS: rd_mux = {26'd0, irq_status_q};
      ADDR_IRQ_ENABLE: rd_mux = {26'd0, irq_enable_q};
      ADDR_CNT_REJECT: rd_mux = cnt_value[IRQ_REJECT*CNT_W+:CNT_W];
      ADDR_CNT_LATE: rd_mux = cnt_value[IRQ_LATE*CNT_W+:CNT_W];
      ADDR_CNT_COLLISION: rd_mux = cnt_value[IRQ_COLLISION*CNT_W+:CNT_W];
      ADDR_CNT_OVERFLOW: rd_mux = cnt_value[IRQ_OVERFLOW*CNT_W+:CNT_W];
      ADDR_CNT_MISS: rd_mux = cnt_value[IRQ_MISS*CNT_W+:CNT_W];
      ADDR_CNT_CT_REFUSED: rd_mux = cnt_value[IRQ_CT_REFUSED*CNT_W+:CNT_W];
      ADDR_SC_FLOOR: rd_mux = {26'd0, sc_floor_q};
      ADDR_SC_CAP: rd_mux = {26'd0, sc_cap_q};
      ADDR_SC_POOL_CREDIT: rd_mux = {20'd0, sc_pool_credit_q};
      ADDR_SC_POOL_MAX: rd_mux = {16'd0, sc_pool_max_q};
      ADDR_SC_SOFT_MARK: rd_mux = {28'd0, sc_soft_mark_q};
      ADDR_SC_HIGH_MARK: rd_mux = {28'd0, sc_high_mark_q};
      ADDR_SC_QUANTUM: rd_mux = {26'd0, sc_quantum_q};
      ADDR_SC_POOL_LEVEL: rd_mux = {16'd0, sc_rg_pool_level};
      default: begin
        if (sel_prf) rd_mux = prf_rd_flat[prf_num*APB_DW+:APB_DW];
        else if (sel_hist) rd_mux = hist_value[hist_bin*CNT_W+:CNT_W];
      end
    endcase
  end

endmodule
