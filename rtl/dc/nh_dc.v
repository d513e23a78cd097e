// Decoder array: layered offset min-sum over four interleaved codeword slots,
// one block row per cycle. The 64 column slices hold the posteriors and the
// check-node groups compute the new messages, so every row passes a four-stage
// loop from posterior read to write back. Slot control runs the rows and talks
// to the scheduler, load and unload move codewords in and out.
module nh_dc #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    sc_dc_load_valid,
    sc_dc_load_dslot,
    sc_dc_load_islot,
    sc_dc_load_cwd,
    sc_dc_load_desc,
    dc_sc_slot_free,
    dc_sc_bnd_valid,
    dc_sc_bnd_dslot,
    dc_sc_bnd_iters,
    dc_sc_bnd_clean,
    sc_dc_dec_valid,
    sc_dc_dec_dslot,
    sc_dc_dec_stop,
    sc_dc_dec_last,
    gs_tag_aborted,
    dc_ig_rd_valid,
    dc_ig_rd_slot,
    dc_ig_rd_word,
    ig_dc_rd_valid,
    ig_dc_rd_data,
    dc_ig_release_valid,
    dc_ig_release_slot,
    ct_slot_zlog,
    ct_slot_mb,
    ct_slot_nb,
    dc_ct_rd_valid,
    dc_ct_rd_slot,
    dc_ct_rd_row,
    ct_dc_row_en,
    ct_dc_row_shift,
    dc_ro_wr_valid,
    dc_ro_wr_desc,
    dc_ro_wr_page,
    dc_ro_wr_data,
    dc_ro_done_valid,
    dc_ro_done_desc,
    dc_ro_done_iters,
    dc_ro_done_failed,
    dc_ro_done_aborted,
    dc_ro_done_corr_bits
);

  `include "nh_defs.vh"

  localparam GROUP = 8;
  localparam GROUPS = ZMAX / GROUP;
  localparam MOVE_W = COL_W * NB_MAX;
  localparam CELLS = NB_MAX * ZMAX;
  localparam GROUP_CELLS = NB_MAX * GROUP;
  localparam SETTLE_W = 3;

  input wire clk;
  input wire rst_n;

  // admission from the scheduler
  input wire sc_dc_load_valid;
  input wire [DSLOT_W-1:0] sc_dc_load_dslot;
  input wire [ISLOT_W-1:0] sc_dc_load_islot;
  input wire [CWD_W-1:0] sc_dc_load_cwd;
  input wire [DESC_W-1:0] sc_dc_load_desc;
  output wire [DEC_SLOTS-1:0] dc_sc_slot_free;

  // iteration boundary
  output wire dc_sc_bnd_valid;
  output wire [DSLOT_W-1:0] dc_sc_bnd_dslot;
  output wire [ITER_W-1:0] dc_sc_bnd_iters;
  output wire dc_sc_bnd_clean;
  input wire sc_dc_dec_valid;
  input wire [DSLOT_W-1:0] sc_dc_dec_dslot;
  input wire sc_dc_dec_stop;
  input wire sc_dc_dec_last;

  input wire [BT_DEPTH-1:0] gs_tag_aborted;

  // ingest slots
  output wire dc_ig_rd_valid;
  output wire [ISLOT_W-1:0] dc_ig_rd_slot;
  output wire [IWORD_W-1:0] dc_ig_rd_word;
  input wire ig_dc_rd_valid;
  input wire [ING_RAM_W-1:0] ig_dc_rd_data;
  output wire dc_ig_release_valid;
  output wire [ISLOT_W-1:0] dc_ig_release_slot;

  // code table
  input wire [CSLOT_N*ZLOG_W-1:0] ct_slot_zlog;
  input wire [CSLOT_N*ROW_W-1:0] ct_slot_mb;
  input wire [CSLOT_N*NB_W-1:0] ct_slot_nb;
  output wire dc_ct_rd_valid;
  output wire [CSLOT_W-1:0] dc_ct_rd_slot;
  output wire [ROW_W-1:0] dc_ct_rd_row;
  input wire [NB_MAX-1:0] ct_dc_row_en;
  input wire [NB_MAX*SHIFT_W-1:0] ct_dc_row_shift;

  // reorder
  output wire dc_ro_wr_valid;
  output wire [DESC_W-1:0] dc_ro_wr_desc;
  output wire [CWPAGE_W-1:0] dc_ro_wr_page;
  output wire [PAGE_BITS-1:0] dc_ro_wr_data;
  output wire dc_ro_done_valid;
  output wire [DESC_W-1:0] dc_ro_done_desc;
  output wire [ITER_W-1:0] dc_ro_done_iters;
  output wire dc_ro_done_failed;
  output wire dc_ro_done_aborted;
  output wire [CW_W-1:0] dc_ro_done_corr_bits;

  genvar c;
  genvar g;

  // slot control to the row pipeline
  wire p2_read;
  wire [DSLOT_W-1:0] p2_slot;
  wire [ROW_W-1:0] p2_row;
  wire p1_valid;
  wire [DSLOT_W-1:0] p1_slot;
  wire p1_zero;
  wire [NB_MAX-1:0] p1_en;
  wire [NB_MAX*SHIFT_W-1:0] p1_shift;
  wire [DSLOT_W-1:0] s1_slot;
  wire [MOVE_W-1:0] s1_move;
  wire s1_check;
  wire [TAG_W-1:0] s1_tag;
  wire [ZMAX-1:0] s3_zmask;
  wire s3_fail;
  wire [DSLOT_W-1:0] s4_slot;
  wire s4_write;
  wire s4_rot;
  wire s4_msg_write;
  wire [ROW_W-1:0] s4_row;
  wire [TAG_W-1:0] s4_tag;
  wire [ZMAX-1:0] s4_zmask;
  wire [MOVE_W-1:0] s4_move;
  wire [NB_MAX-1:0] s5_flip;

  // message memory
  wire [DSLOT_W-1:0] p3_slot;
  wire [ZMAX*MSG_W-1:0] s1_msg;
  wire [TAG_W-1:0] s1_msg_tag;
  wire [ZMAX*MSG_W-1:0] s4_msg;
  wire [DEC_SLOTS-1:0] bank_read;
  wire [DEC_SLOTS-1:0] bank_write;

  // check-node buses, column slice view and group view
  wire [CELLS-1:0] column_old_sign;
  wire [CELLS*MAG_W-1:0] column_old_mag;
  wire [CELLS*MIN_W-1:0] column_mag;
  wire [CELLS-1:0] column_sgnq;
  wire [CELLS-1:0] column_sgnp;
  wire [CELLS-1:0] column_sgnq4;
  wire [CELLS*MAG_W-1:0] column_new_mag;
  wire [CELLS-1:0] group_old_sign;
  wire [CELLS*MAG_W-1:0] group_old_mag;
  wire [CELLS*MIN_W-1:0] group_mag;
  wire [CELLS-1:0] group_sgnq;
  wire [CELLS-1:0] group_sgnp;
  wire [CELLS-1:0] group_sgnq4;
  wire [CELLS*MAG_W-1:0] group_new_mag;
  wire [ZMAX-1:0] node_prod;
  wire [GROUPS-1:0] group_fail;

  // load and unload
  wire ld_done_valid;
  wire [DSLOT_W-1:0] ld_done_slot;
  wire ld_done_aborted;
  wire [NB_MAX-1:0] ld_we;
  wire [DSLOT_W-1:0] ld_slot;
  wire [CELLS*LLR_W-1:0] ld_llr;
  wire ul_push_valid;
  wire [DSLOT_W-1:0] ul_push_slot;
  wire [DESC_W-1:0] ul_push_desc;
  wire [TAG_W-1:0] ul_push_tag;
  wire [CW_W-1:0] ul_push_p;
  wire [CW_W-1:0] ul_push_s;
  wire [CW_W-1:0] ul_push_k;
  wire [CW_W-1:0] ul_push_n;
  wire [ZLOG_W-1:0] ul_push_zlog;
  wire [ITER_W-1:0] ul_push_iters;
  wire ul_push_failed;
  wire ul_push_aborted;
  wire [SETTLE_W-1:0] ul_push_settle;
  wire [DEC_SLOTS-1:0] ul_due;
  wire [DEC_SLOTS-1:0] ul_queued;
  wire ul_crowded;
  wire [DSLOT_W-1:0] ul_slot;
  wire ul_reading;
  wire [IWORD_W:0] ul_word;
  wire [ZLOG_W-1:0] ul_zlog;
  wire [CELLS-1:0] ul_hard;
  wire [CELLS-1:0] ul_chan;

  // slot control
  nh_dc_ctl #(
      .ZMAX(ZMAX)
  ) u_ctl (
      .clk             (clk),
      .rst_n           (rst_n),
      .sc_dc_load_valid(sc_dc_load_valid),
      .sc_dc_load_dslot(sc_dc_load_dslot),
      .sc_dc_load_cwd  (sc_dc_load_cwd),
      .sc_dc_load_desc (sc_dc_load_desc),
      .dc_sc_slot_free (dc_sc_slot_free),
      .dc_sc_bnd_valid (dc_sc_bnd_valid),
      .dc_sc_bnd_dslot (dc_sc_bnd_dslot),
      .dc_sc_bnd_iters (dc_sc_bnd_iters),
      .dc_sc_bnd_clean (dc_sc_bnd_clean),
      .sc_dc_dec_valid (sc_dc_dec_valid),
      .sc_dc_dec_dslot (sc_dc_dec_dslot),
      .sc_dc_dec_stop  (sc_dc_dec_stop),
      .sc_dc_dec_last  (sc_dc_dec_last),
      .gs_tag_aborted  (gs_tag_aborted),
      .ct_slot_zlog    (ct_slot_zlog),
      .ct_slot_mb      (ct_slot_mb),
      .dc_ct_rd_valid  (dc_ct_rd_valid),
      .dc_ct_rd_slot   (dc_ct_rd_slot),
      .dc_ct_rd_row    (dc_ct_rd_row),
      .ct_dc_row_en    (ct_dc_row_en),
      .ct_dc_row_shift (ct_dc_row_shift),
      .ld_done_valid   (ld_done_valid),
      .ld_done_slot    (ld_done_slot),
      .ld_done_aborted (ld_done_aborted),
      .ld_we           (ld_we),
      .ld_slot         (ld_slot),
      .ul_push_valid   (ul_push_valid),
      .ul_push_slot    (ul_push_slot),
      .ul_push_desc    (ul_push_desc),
      .ul_push_tag     (ul_push_tag),
      .ul_push_p       (ul_push_p),
      .ul_push_s       (ul_push_s),
      .ul_push_k       (ul_push_k),
      .ul_push_n       (ul_push_n),
      .ul_push_zlog    (ul_push_zlog),
      .ul_push_iters   (ul_push_iters),
      .ul_push_failed  (ul_push_failed),
      .ul_push_aborted (ul_push_aborted),
      .ul_push_settle  (ul_push_settle),
      .ul_due          (ul_due),
      .ul_queued       (ul_queued),
      .ul_crowded      (ul_crowded),
      .ul_reading      (ul_reading),
      .ul_slot         (ul_slot),
      .p2_read         (p2_read),
      .p2_slot         (p2_slot),
      .p2_row          (p2_row),
      .p1_valid        (p1_valid),
      .p1_slot         (p1_slot),
      .p1_zero         (p1_zero),
      .p1_en           (p1_en),
      .p1_shift        (p1_shift),
      .s1_slot         (s1_slot),
      .s1_move         (s1_move),
      .s1_check        (s1_check),
      .s1_tag          (s1_tag),
      .s3_zmask        (s3_zmask),
      .s3_fail         (s3_fail),
      .s4_slot         (s4_slot),
      .s4_write        (s4_write),
      .s4_rot          (s4_rot),
      .s4_msg_write    (s4_msg_write),
      .s4_row          (s4_row),
      .s4_tag          (s4_tag),
      .s4_zmask        (s4_zmask),
      .s4_move         (s4_move),
      .s5_flip         (s5_flip)
  );

  // message memory
  // The code table request of a cycle is the message read of the next, whose
  // slot is the one after, because slots take turns. A row that reads its
  // messages as zero is fetched all the same.
  assign p3_slot = p2_slot + 1'b1;

  nh_dc_msg #(
      .ZMAX(ZMAX)
  ) u_msg (
      .clk       (clk),
      .rst_n     (rst_n),
      .p3_read   (dc_ct_rd_valid),
      .p3_slot   (p3_slot),
      .p3_row    (dc_ct_rd_row),
      .p1_slot   (p1_slot),
      .p1_zero   (p1_zero),
      .s1_msg    (s1_msg),
      .s1_msg_tag(s1_msg_tag),
      .s4_write  (s4_msg_write),
      .s4_slot   (s4_slot),
      .s4_row    (s4_row),
      .s4_tag    (s4_tag),
      .s4_msg    (s4_msg),
      .bank_read (bank_read),
      .bank_write(bank_write)
  );

  // check-node links
  // A column slice takes its entries in node order, and a group takes the
  // entries of its eight nodes column by column. Every link moves the eight
  // entries of one group in one column.
  for (g = 0; g < GROUPS; g = g + 1) begin : g_link
    for (c = 0; c < NB_MAX; c = c + 1) begin : g_column
      localparam COLUMN_AT = c * ZMAX + g * GROUP;
      localparam GROUP_AT = (g * NB_MAX + c) * GROUP;

      assign column_old_sign[COLUMN_AT+:GROUP] = group_old_sign[GROUP_AT+:GROUP];
      assign column_old_mag[COLUMN_AT*MAG_W+:GROUP*MAG_W] = group_old_mag[GROUP_AT*MAG_W+:GROUP*MAG_W];
      assign group_mag[GROUP_AT*MIN_W+:GROUP*MIN_W] = column_mag[COLUMN_AT*MIN_W+:GROUP*MIN_W];
      assign group_sgnq[GROUP_AT+:GROUP] = column_sgnq[COLUMN_AT+:GROUP];
      assign group_sgnp[GROUP_AT+:GROUP] = column_sgnp[COLUMN_AT+:GROUP];
      assign group_sgnq4[GROUP_AT+:GROUP] = column_sgnq4[COLUMN_AT+:GROUP];
      assign column_new_mag[COLUMN_AT*MAG_W+:GROUP*MAG_W] = group_new_mag[GROUP_AT*MAG_W+:GROUP*MAG_W];
    end
  end

  // column slices
  for (c = 0; c < NB_MAX; c = c + 1) begin : g_col
    nh_dc_col #(
        .ZMAX(ZMAX)
    ) u_col (
        .clk        (clk),
        .rst_n      (rst_n),
        .p1_valid   (p1_valid),
        .p1_slot    (p1_slot),
        .p1_en      (p1_en[c]),
        .p1_shift   (p1_shift[c*SHIFT_W+:SHIFT_W]),
        .s1_slot    (s1_slot),
        .s1_old_sign(column_old_sign[c*ZMAX+:ZMAX]),
        .s1_old_mag (column_old_mag[c*ZMAX*MAG_W+:ZMAX*MAG_W]),
        .s2_mag     (column_mag[c*ZMAX*MIN_W+:ZMAX*MIN_W]),
        .s2_sgnq    (column_sgnq[c*ZMAX+:ZMAX]),
        .s2_sgnp    (column_sgnp[c*ZMAX+:ZMAX]),
        .s4_slot    (s4_slot),
        .s4_write   (s4_write),
        .s4_rot     (s4_rot),
        .s4_zmask   (s4_zmask),
        .s4_prod    (node_prod),
        .s4_new_mag (column_new_mag[c*ZMAX*MAG_W+:ZMAX*MAG_W]),
        .s4_sgnq    (column_sgnq4[c*ZMAX+:ZMAX]),
        .s5_flip    (s5_flip[c]),
        .ld_we      (ld_we[c]),
        .ld_slot    (ld_slot),
        .ld_llr     (ld_llr[c*ZMAX*LLR_W+:ZMAX*LLR_W]),
        .ul_slot    (ul_slot),
        .ul_hard    (ul_hard[c*ZMAX+:ZMAX]),
        .ul_chan    (ul_chan[c*ZMAX+:ZMAX])
    );
  end

  // check-node groups
  for (g = 0; g < GROUPS; g = g + 1) begin : g_group
    nh_dc_cng #(
        .ZMAX(ZMAX)
    ) u_cng (
        .clk        (clk),
        .s1_msg     (s1_msg[g*GROUP*MSG_W+:GROUP*MSG_W]),
        .s1_move    (s1_move),
        .s1_old_sign(group_old_sign[g*GROUP_CELLS+:GROUP_CELLS]),
        .s1_old_mag (group_old_mag[g*GROUP_CELLS*MAG_W+:GROUP_CELLS*MAG_W]),
        .s2_mag     (group_mag[g*GROUP_CELLS*MIN_W+:GROUP_CELLS*MIN_W]),
        .s2_sgnq    (group_sgnq[g*GROUP_CELLS+:GROUP_CELLS]),
        .s2_sgnp    (group_sgnp[g*GROUP_CELLS+:GROUP_CELLS]),
        .s3_zmask   (s3_zmask[g*GROUP+:GROUP]),
        .s3_fail    (group_fail[g]),
        .s4_sgnq    (group_sgnq4[g*GROUP_CELLS+:GROUP_CELLS]),
        .s4_move    (s4_move),
        .s4_prod    (node_prod[g*GROUP+:GROUP]),
        .s4_new_mag (group_new_mag[g*GROUP_CELLS*MAG_W+:GROUP_CELLS*MAG_W]),
        .s4_msg     (s4_msg[g*GROUP*MSG_W+:GROUP*MSG_W])
    );
  end

  assign s3_fail = |group_fail;

  // N comes with the descriptor, and read data is timed from the request
  wire unused_inputs = ig_dc_rd_valid || (|ct_slot_nb);

  // load
  nh_dc_load #(
      .ZMAX(ZMAX)
  ) u_load (
      .clk                (clk),
      .rst_n              (rst_n),
      .sc_dc_load_valid   (sc_dc_load_valid),
      .sc_dc_load_dslot   (sc_dc_load_dslot),
      .sc_dc_load_islot   (sc_dc_load_islot),
      .sc_dc_load_tag     (sc_dc_load_cwd[CWD_TAG_LSB+:TAG_W]),
      .sc_dc_load_cslot   (sc_dc_load_cwd[CWD_CSLOT_LSB+:CSLOT_W]),
      .sc_dc_load_n       (sc_dc_load_cwd[CWD_N_LSB+:CW_W]),
      .ct_slot_zlog       (ct_slot_zlog),
      .gs_tag_aborted     (gs_tag_aborted),
      .ul_due             (ul_due),
      .ul_queued          (ul_queued),
      .ul_reading         (ul_reading),
      .ul_slot            (ul_slot),
      .ul_word            (ul_word),
      .ul_zlog            (ul_zlog),
      .dc_ig_rd_valid     (dc_ig_rd_valid),
      .dc_ig_rd_slot      (dc_ig_rd_slot),
      .dc_ig_rd_word      (dc_ig_rd_word),
      .ig_dc_rd_data      (ig_dc_rd_data),
      .dc_ig_release_valid(dc_ig_release_valid),
      .dc_ig_release_slot (dc_ig_release_slot),
      .ld_done_valid      (ld_done_valid),
      .ld_done_slot       (ld_done_slot),
      .ld_done_aborted    (ld_done_aborted),
      .ld_we              (ld_we),
      .ld_slot            (ld_slot),
      .ld_llr             (ld_llr)
  );

  // unload
  nh_dc_unload #(
      .ZMAX(ZMAX)
  ) u_unload (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ul_push_valid       (ul_push_valid),
      .ul_push_slot        (ul_push_slot),
      .ul_push_desc        (ul_push_desc),
      .ul_push_tag         (ul_push_tag),
      .ul_push_p           (ul_push_p),
      .ul_push_s           (ul_push_s),
      .ul_push_k           (ul_push_k),
      .ul_push_n           (ul_push_n),
      .ul_push_zlog        (ul_push_zlog),
      .ul_push_iters       (ul_push_iters),
      .ul_push_failed      (ul_push_failed),
      .ul_push_aborted     (ul_push_aborted),
      .ul_push_settle      (ul_push_settle),
      .gs_tag_aborted      (gs_tag_aborted),
      .ul_queued           (ul_queued),
      .ul_crowded          (ul_crowded),
      .ul_slot             (ul_slot),
      .ul_reading          (ul_reading),
      .ul_word             (ul_word),
      .ul_zlog             (ul_zlog),
      .ul_hard             (ul_hard),
      .ul_chan             (ul_chan),
      .dc_ro_wr_valid      (dc_ro_wr_valid),
      .dc_ro_wr_desc       (dc_ro_wr_desc),
      .dc_ro_wr_page       (dc_ro_wr_page),
      .dc_ro_wr_data       (dc_ro_wr_data),
      .dc_ro_done_valid    (dc_ro_done_valid),
      .dc_ro_done_desc     (dc_ro_done_desc),
      .dc_ro_done_iters    (dc_ro_done_iters),
      .dc_ro_done_failed   (dc_ro_done_failed),
      .dc_ro_done_aborted  (dc_ro_done_aborted),
      .dc_ro_done_corr_bits(dc_ro_done_corr_bits)
  );

endmodule
