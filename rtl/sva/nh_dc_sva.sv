// Checker of the decoder array, bound into nh_dc
module nh_dc_sva #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    sc_dc_load_valid,
    sc_dc_load_dslot,
    sc_dc_load_islot,
    sc_dc_load_desc,
    dc_sc_slot_free,
    dc_sc_bnd_valid,
    dc_sc_bnd_dslot,
    dc_sc_bnd_clean,
    sc_dc_dec_valid,
    sc_dc_dec_dslot,
    sc_dc_dec_stop,
    sc_dc_dec_last,
    dc_ig_rd_valid,
    dc_ig_rd_slot,
    ig_dc_rd_valid,
    dc_ig_release_valid,
    dc_ig_release_slot,
    dc_ro_wr_valid,
    dc_ro_wr_desc,
    dc_ro_done_valid,
    dc_ro_done_desc,
    bank_read,
    bank_write,
    p3_read,
    p3_slot,
    p3_row,
    p2_read,
    p2_slot,
    p2_row,
    s1_check,
    s1_tag,
    s1_msg_tag,
    p1_valid,
    p1_slot,
    p1_en,
    s4_write,
    s4_slot,
    s4_rot,
    ld_we,
    ld_slot,
    ul_queued,
    ul_reading,
    ul_slot,
    ul_word,
    ul_zlog
);

  `include "nh_defs.vh"

  localparam DESCS = 1 << DESC_W;

  input wire clk;
  input wire rst_n;
  input wire sc_dc_load_valid;
  input wire [DSLOT_W-1:0] sc_dc_load_dslot;
  input wire [ISLOT_W-1:0] sc_dc_load_islot;
  input wire [DESC_W-1:0] sc_dc_load_desc;
  input wire [DEC_SLOTS-1:0] dc_sc_slot_free;
  input wire dc_sc_bnd_valid;
  input wire [DSLOT_W-1:0] dc_sc_bnd_dslot;
  input wire dc_sc_bnd_clean;
  input wire sc_dc_dec_stop;
  input wire sc_dc_dec_last;
  input wire sc_dc_dec_valid;
  input wire [DSLOT_W-1:0] sc_dc_dec_dslot;
  input wire dc_ig_rd_valid;
  input wire [ISLOT_W-1:0] dc_ig_rd_slot;
  input wire ig_dc_rd_valid;
  input wire dc_ig_release_valid;
  input wire [ISLOT_W-1:0] dc_ig_release_slot;
  input wire dc_ro_wr_valid;
  input wire [DESC_W-1:0] dc_ro_wr_desc;
  input wire dc_ro_done_valid;
  input wire [DESC_W-1:0] dc_ro_done_desc;
  input wire [DEC_SLOTS-1:0] bank_read;
  input wire [DEC_SLOTS-1:0] bank_write;
  input wire p3_read;
  input wire [DSLOT_W-1:0] p3_slot;
  input wire [ROW_W-1:0] p3_row;
  input wire p2_read;
  input wire [DSLOT_W-1:0] p2_slot;
  input wire [ROW_W-1:0] p2_row;
  input wire s1_check;
  input wire [TAG_W-1:0] s1_tag;
  input wire [TAG_W-1:0] s1_msg_tag;
  input wire p1_valid;
  input wire [DSLOT_W-1:0] p1_slot;
  input wire [NB_MAX-1:0] p1_en;
  input wire s4_write;
  input wire [DSLOT_W-1:0] s4_slot;
  input wire s4_rot;
  input wire [NB_MAX-1:0] ld_we;
  input wire [DSLOT_W-1:0] ld_slot;
  input wire [DEC_SLOTS-1:0] ul_queued;
  input wire ul_reading;
  input wire [DSLOT_W-1:0] ul_slot;
  input wire [IWORD_W:0] ul_word;
  input wire [ZLOG_W-1:0] ul_zlog;

  // Checks wait for the unit's first reset, because until then its flops hold
  // random start-up values. The flag is set at a clock edge inside the reset,
  // because the prove flow of the pdr engine turned an asynchronous set of it
  // into a latch and left every property vacuous.
  reg armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  wire on = rst_n && armed_q;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!on);

  // message memory: a message read in p2 finds its bank reading, and the
  // bank-level checks are in the memory's own checker
  message_read_in_bank :
  assert property (!p2_read || (bank_read[p2_slot] && !bank_write[p2_slot]));

  // the message read set up in p3 is the row that p2 reads
  message_read_ahead :
  assert property (p2_read |-> $past(
      p3_read
  ) && $past(
      p3_slot
  ) == p2_slot && $past(
      p3_row
  ) == p2_row);

  // old messages after the first iteration belong to the slot's burst
  message_tag_matches :
  assert property (s1_check |-> s1_msg_tag == s1_tag);

  // rows from pre-stage p1 to stage 4, with the columns they enable and
  // whether one of those had not been loaded when the row issued
  reg [NB_MAX-1:0] loaded_q[0:DEC_SLOTS-1];
  reg [3:0] row_valid_q;
  reg [3:0] row_gap_q;
  reg [DSLOT_W-1:0] row_slot_q[0:3];
  reg [NB_MAX-1:0] row_en_q[0:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < DEC_SLOTS; m = m + 1) loaded_q[m] <= {NB_MAX{1'b0}};
      row_valid_q <= 4'd0;
      row_gap_q   <= 4'd0;
    end else begin
      for (int m = 0; m < DEC_SLOTS; m = m + 1) begin
        if (sc_dc_load_valid && (sc_dc_load_dslot == m[DSLOT_W-1:0])) loaded_q[m] <= {NB_MAX{1'b0}};
        else if (ld_slot == m[DSLOT_W-1:0]) loaded_q[m] <= loaded_q[m] | ld_we;
      end
      row_valid_q <= {row_valid_q[2:0], p1_valid};
      row_gap_q   <= {row_gap_q[2:0], |(p1_en & ~loaded_q[p1_slot])};
    end
  end

  always @(posedge clk) begin
    row_slot_q[0] <= p1_slot;
    row_en_q[0]   <= p1_en;
    for (int i = 1; i < 4; i = i + 1) begin
      row_slot_q[i] <= row_slot_q[i-1];
      row_en_q[i]   <= row_en_q[i-1];
    end
  end

  // a decoding row reads only columns that its codeword's load has written
  row_on_loaded_columns :
  assert property (s4_write && !s4_rot |-> !row_gap_q[3]);

  // no load write to a column that a row of the slot holds in stages 1 to 4,
  // so a slot is reloaded only after its last row has written back
  wire [3:0] row_meets_load;

  for (genvar i = 0; i < 4; i = i + 1) begin : g_meet
    assign row_meets_load[i] = row_valid_q[i] && (row_slot_q[i] == ld_slot) &&
        ((row_en_q[i] & ld_we) != {NB_MAX{1'b0}});
  end

  load_apart_from_rows :
  assert property (row_meets_load == 4'd0);

  // a load writes only columns that the slot's previous unload has read, and
  // nothing while that unload is still queued
  localparam COLS_W = IWORD_W + 3 + ZLOG_MAX - ZLOG_MIN;
  localparam WORD_LOG = ZLOG_MAX + 2;
  localparam [ZLOG_W-1:0] WORD_ZLOG = WORD_LOG[ZLOG_W-1:0];

  wire ul_live = ul_reading && !ul_word[IWORD_W];
  wire [IWORD_W:0] words_read = ul_live ? ul_word + 1'b1 : {(IWORD_W + 1) {1'b0}};
  wire [IWORD_W:0] words_done = ul_live ? ul_word : {(IWORD_W + 1) {1'b0}};
  wire [COLS_W-1:0] read_base = {{(COLS_W - IWORD_W - 1) {1'b0}}, words_read};
  wire [COLS_W-1:0] done_base = {{(COLS_W - IWORD_W - 1) {1'b0}}, words_done};
  wire [COLS_W-1:0] cols_read = read_base << (WORD_ZLOG - ul_zlog);
  wire [COLS_W-1:0] cols_done = done_base << (WORD_ZLOG - ul_zlog);
  wire [NB_MAX-1:0] col_unread;
  wire [NB_MAX-1:0] col_pending;

  for (genvar c = 0; c < NB_MAX; c = c + 1) begin : g_unread
    assign col_unread[c]  = (c >= cols_read);
    assign col_pending[c] = (c >= cols_done);
  end

  load_behind_unload :
  assert property (ul_reading && (ld_slot == ul_slot) |-> (ld_we & col_unread) == {NB_MAX{1'b0}});

  load_after_queued_unload :
  assert property ((|ld_we) |-> !ul_queued[ld_slot]);

  // unload reads a column only after the last write back of its codeword
  unload_reads_settled_columns :
  assert property (ul_live && s4_write && (s4_slot == ul_slot) |->
                   (row_en_q[3] & col_pending) == {NB_MAX{1'b0}});

  // admission and the boundary handshake
  // The scheduler loads a slot in the cycle after it saw it free, and every
  // slot is free when reset ends.
  reg [DEC_SLOTS-1:0] free_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_q <= {DEC_SLOTS{1'b1}};
    else free_q <= dc_sc_slot_free;
  end

  load_into_free_slot :
  assert property (sc_dc_load_valid |-> free_q[sc_dc_load_dslot]);

  boundary_answered_next_cycle :
  assert property (dc_sc_bnd_valid |=> sc_dc_dec_valid && (sc_dc_dec_dslot == $past(
      dc_sc_bnd_dslot
  )));

  // a boundary names the slot whose row wrote back two cycles before
  boundary_after_write_back :
  assert property (dc_sc_bnd_valid |-> $past(
      s4_write && !s4_rot, 2
  ) && ($past(
      s4_slot, 2
  ) == dc_sc_bnd_dslot));

  clean_iteration_stops :
  assert property (dc_sc_bnd_valid && dc_sc_bnd_clean |=> sc_dc_dec_stop);

  // An announced last iteration ends without a boundary report
  reg [DEC_SLOTS-1:0] last_due_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_due_q <= {DEC_SLOTS{1'b0}};
    end else begin
      for (int m = 0; m < DEC_SLOTS; m = m + 1) begin
        if (sc_dc_load_valid && (sc_dc_load_dslot == m[DSLOT_W-1:0])) last_due_q[m] <= 1'b0;
        else if (sc_dc_dec_valid && sc_dc_dec_last && (sc_dc_dec_dslot == m[DSLOT_W-1:0]))
          last_due_q[m] <= 1'b1;
      end
    end
  end

  last_only_with_continue :
  assert property (sc_dc_dec_valid && sc_dc_dec_last |-> !sc_dc_dec_stop);

  no_boundary_after_last :
  assert property (dc_sc_bnd_valid |-> !last_due_q[dc_sc_bnd_dslot]);

  decision_only_after_boundary :
  assert property (sc_dc_dec_valid |-> $past(
      dc_sc_bnd_valid
  ) && (sc_dc_dec_dslot == $past(
      dc_sc_bnd_dslot
  )));

  // ingest slots: read and released only while admitted, released once
  reg [ING_SLOTS-1:0] islot_held_q;
  reg [IG_RD_LAT-1:0] rd_pending_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      islot_held_q <= {ING_SLOTS{1'b0}};
      rd_pending_q <= {IG_RD_LAT{1'b0}};
    end else begin
      if (dc_ig_release_valid) islot_held_q[dc_ig_release_slot] <= 1'b0;
      if (sc_dc_load_valid) islot_held_q[sc_dc_load_islot] <= 1'b1;
      rd_pending_q <= {rd_pending_q[IG_RD_LAT-2:0], dc_ig_rd_valid};
    end
  end

  load_of_unheld_ingest_slot :
  assert property (sc_dc_load_valid |-> !islot_held_q[sc_dc_load_islot]);

  read_of_held_ingest_slot :
  assert property (dc_ig_rd_valid |-> islot_held_q[dc_ig_rd_slot]);

  release_of_held_ingest_slot :
  assert property (dc_ig_release_valid |-> islot_held_q[dc_ig_release_slot]);

  read_data_on_time :
  assert property (ig_dc_rd_valid == rd_pending_q[IG_RD_LAT-1]);

  // one completion per load, pages only before it
  reg [DESCS-1:0] desc_open_q;
  integer open_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_open_q <= {DESCS{1'b0}};
    end else begin
      if (dc_ro_done_valid) desc_open_q[dc_ro_done_desc] <= 1'b0;
      if (sc_dc_load_valid) desc_open_q[sc_dc_load_desc] <= 1'b1;
    end
  end

  always @(*) begin
    open_count = 0;
    for (int d = 0; d < DESCS; d = d + 1) open_count = open_count + desc_open_q[d];
  end

  load_of_closed_descriptor :
  assert property (sc_dc_load_valid |-> !desc_open_q[sc_dc_load_desc]);

  completion_of_open_descriptor :
  assert property (dc_ro_done_valid |-> desc_open_q[dc_ro_done_desc]);

  page_of_open_descriptor :
  assert property (dc_ro_wr_valid |-> desc_open_q[dc_ro_wr_desc]);

  // A slot is free once its codeword stops, so besides the four slots there
  // can be one codeword queued for unload per slot, one more for a slot loaded
  // before its announced last iteration was pushed, and the one being unloaded.
  open_codewords_bounded :
  assert property (open_count <= 2 * DEC_SLOTS + 2);

endmodule

`ifndef FORMAL

bind nh_dc nh_dc_sva #(
    .ZMAX(ZMAX)
) u_dc_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .sc_dc_load_valid   (sc_dc_load_valid),
    .sc_dc_load_dslot   (sc_dc_load_dslot),
    .sc_dc_load_islot   (sc_dc_load_islot),
    .sc_dc_load_desc    (sc_dc_load_desc),
    .dc_sc_slot_free    (dc_sc_slot_free),
    .dc_sc_bnd_valid    (dc_sc_bnd_valid),
    .dc_sc_bnd_dslot    (dc_sc_bnd_dslot),
    .dc_sc_bnd_clean    (dc_sc_bnd_clean),
    .sc_dc_dec_valid    (sc_dc_dec_valid),
    .sc_dc_dec_dslot    (sc_dc_dec_dslot),
    .sc_dc_dec_stop     (sc_dc_dec_stop),
    .sc_dc_dec_last     (sc_dc_dec_last),
    .dc_ig_rd_valid     (dc_ig_rd_valid),
    .dc_ig_rd_slot      (dc_ig_rd_slot),
    .ig_dc_rd_valid     (ig_dc_rd_valid),
    .dc_ig_release_valid(dc_ig_release_valid),
    .dc_ig_release_slot (dc_ig_release_slot),
    .dc_ro_wr_valid     (dc_ro_wr_valid),
    .dc_ro_wr_desc      (dc_ro_wr_desc),
    .dc_ro_done_valid   (dc_ro_done_valid),
    .dc_ro_done_desc    (dc_ro_done_desc),
    .bank_read          (bank_read),
    .bank_write         (bank_write),
    .p3_read            (dc_ct_rd_valid),
    .p3_slot            (p3_slot),
    .p3_row             (dc_ct_rd_row),
    .p2_read            (p2_read),
    .p2_slot            (p2_slot),
    .p2_row             (p2_row),
    .s1_check           (s1_check),
    .s1_tag             (s1_tag),
    .s1_msg_tag         (s1_msg_tag),
    .p1_valid           (p1_valid),
    .p1_slot            (p1_slot),
    .p1_en              (p1_en),
    .s4_write           (s4_write),
    .s4_slot            (s4_slot),
    .s4_rot             (s4_rot),
    .ld_we              (ld_we),
    .ld_slot            (ld_slot),
    .ul_queued          (ul_queued),
    .ul_reading         (ul_reading),
    .ul_slot            (ul_slot),
    .ul_word            (ul_word),
    .ul_zlog            (ul_zlog)
);

`endif

// Message memory: the read and the write of a cycle go to different banks,
// and each request reaches its own bank in the next cycle, where a misrouted
// write would silently take the place of a read.
module nh_dc_msg_sva #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    p3_read,
    p3_slot,
    s4_write,
    s4_slot,
    bank_read,
    bank_write
);

  `include "nh_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire p3_read;
  input wire [DSLOT_W-1:0] p3_slot;
  input wire s4_write;
  input wire [DSLOT_W-1:0] s4_slot;
  input wire [DEC_SLOTS-1:0] bank_read;
  input wire [DEC_SLOTS-1:0] bank_write;

  // armed by the first reset
  reg armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  wire on = rst_n && armed_q;

  wire [DEC_SLOTS-1:0] read_bank = p3_read ? ({{(DEC_SLOTS - 1) {1'b0}}, 1'b1} << p3_slot) :
      {DEC_SLOTS{1'b0}};
  wire [DEC_SLOTS-1:0] write_bank = s4_write ? ({{(DEC_SLOTS - 1) {1'b0}}, 1'b1} << s4_slot) :
      {DEC_SLOTS{1'b0}};

  reg [DEC_SLOTS-1:0] read_bank_q;
  reg [DEC_SLOTS-1:0] write_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank_q  <= {DEC_SLOTS{1'b0}};
      write_bank_q <= {DEC_SLOTS{1'b0}};
    end else begin
      read_bank_q  <= read_bank;
      write_bank_q <= write_bank;
    end
  end

  message_bank_one_access :
  assert property (@(posedge clk) disable iff (!on) (read_bank & write_bank) == {DEC_SLOTS{1'b0}});

  message_requests_reach_banks :
  assert property (@(posedge clk) disable iff (!on)
      (bank_read == read_bank_q) && (bank_write == write_bank_q));

endmodule

bind nh_dc_msg nh_dc_msg_sva #(
    .ZMAX(ZMAX)
) u_dc_msg_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .p3_read   (p3_read),
    .p3_slot   (p3_slot),
    .s4_write  (s4_write),
    .s4_slot   (s4_slot),
    .bank_read (bank_read),
    .bank_write(bank_write)
);

// Decoder slot control: load writes keep clear of the previous codeword's
// rows, and every load leaves the slot as exactly one push to unload.
module nh_dc_ctl_sva #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    sc_dc_load_valid,
    sc_dc_load_dslot,
    sc_dc_load_desc,
    load_cslot,
    ct_slot_mb,
    dc_sc_bnd_valid,
    dc_sc_bnd_dslot,
    sc_dc_dec_valid,
    sc_dc_dec_dslot,
    sc_dc_dec_stop,
    ld_done_valid,
    ld_done_slot,
    ld_we,
    ld_slot,
    p1_valid,
    p1_slot,
    issue_rot,
    ul_push_valid,
    ul_push_slot,
    ul_push_desc,
    ul_due,
    ul_queued,
    ul_reading,
    ul_slot
);

  `include "nh_defs.vh"

  localparam STAGES = 4;

  input wire clk;
  input wire rst_n;
  input wire sc_dc_load_valid;
  input wire [DSLOT_W-1:0] sc_dc_load_dslot;
  input wire [DESC_W-1:0] sc_dc_load_desc;
  // code slot of the load command
  input wire [CSLOT_W-1:0] load_cslot;
  input wire [CSLOT_N*ROW_W-1:0] ct_slot_mb;
  input wire dc_sc_bnd_valid;
  input wire [DSLOT_W-1:0] dc_sc_bnd_dslot;
  input wire sc_dc_dec_valid;
  input wire [DSLOT_W-1:0] sc_dc_dec_dslot;
  input wire sc_dc_dec_stop;
  input wire ld_done_valid;
  input wire [DSLOT_W-1:0] ld_done_slot;
  input wire [NB_MAX-1:0] ld_we;
  input wire [DSLOT_W-1:0] ld_slot;
  input wire p1_valid;
  input wire [DSLOT_W-1:0] p1_slot;
  // the row in pre-stage p1 is a rotate-back row
  input wire issue_rot;
  input wire ul_push_valid;
  input wire [DSLOT_W-1:0] ul_push_slot;
  input wire [DESC_W-1:0] ul_push_desc;
  input wire [DEC_SLOTS-1:0] ul_due;
  input wire [DEC_SLOTS-1:0] ul_queued;
  input wire ul_reading;
  input wire [DSLOT_W-1:0] ul_slot;

  // armed by the first reset
  reg armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  wire on = rst_n && armed_q;

  // codeword generation of each slot, stepped by every load
  reg [DEC_SLOTS-1:0] gen_q;

  // rows in stages 1 to 4, each with its slot and whether it belongs to an
  // older codeword than the one loaded last: a rotate-back row always does,
  // another row when a load has landed since its issue
  reg [STAGES-1:0] row_valid_q;
  reg [STAGES-1:0] row_rot_q;
  reg [STAGES-1:0] row_gen_q;
  reg [DSLOT_W-1:0] row_slot_q[0:STAGES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_q <= {DEC_SLOTS{1'b0}};
      row_valid_q <= {STAGES{1'b0}};
      row_rot_q <= {STAGES{1'b0}};
      row_gen_q <= {STAGES{1'b0}};
      for (int i = 0; i < STAGES; i = i + 1) row_slot_q[i] <= {DSLOT_W{1'b0}};
    end else begin
      if (sc_dc_load_valid) gen_q[sc_dc_load_dslot] <= !gen_q[sc_dc_load_dslot];
      row_valid_q <= {row_valid_q[STAGES-2:0], p1_valid};
      row_rot_q <= {row_rot_q[STAGES-2:0], issue_rot};
      row_gen_q <= {row_gen_q[STAGES-2:0], gen_q[p1_slot]};
      row_slot_q[0] <= p1_slot;
      for (int i = 1; i < STAGES; i = i + 1) row_slot_q[i] <= row_slot_q[i-1];
    end
  end

  reg old_row;

  always @(*) begin
    old_row = p1_valid && issue_rot && (p1_slot == ld_slot);
    for (int i = 0; i < STAGES; i = i + 1) begin
      if (row_valid_q[i] && (row_slot_q[i] == ld_slot) &&
          (row_rot_q[i] || (row_gen_q[i] != gen_q[ld_slot])))
        old_row = 1'b1;
    end
  end

  // A load writes no column of its slot while a row of the previous codeword
  // is between pre-stage p1 and its write back.
  load_apart_from_old_rows :
  assert property (@(posedge clk) disable iff (!on) (ld_we == {NB_MAX{1'b0}}) || !old_row);

  // codewords of each slot loaded and not yet pushed to unload, oldest first
  reg [1:0] held_q[0:DEC_SLOTS-1];
  reg [DESC_W-1:0] first_desc_q[0:DEC_SLOTS-1];
  reg [DESC_W-1:0] second_desc_q[0:DEC_SLOTS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < DEC_SLOTS; m = m + 1) held_q[m] <= 2'd0;
    end else begin
      for (int m = 0; m < DEC_SLOTS; m = m + 1) begin
        held_q[m] <= held_q[m] - {1'b0, ul_push_valid && (ul_push_slot == m[DSLOT_W-1:0])} +
            {1'b0, sc_dc_load_valid && (sc_dc_load_dslot == m[DSLOT_W-1:0])};
      end
    end
  end

  always @(posedge clk) begin
    for (int m = 0; m < DEC_SLOTS; m = m + 1) begin
      if (ul_push_valid && (ul_push_slot == m[DSLOT_W-1:0])) first_desc_q[m] <= second_desc_q[m];
      if (sc_dc_load_valid && (sc_dc_load_dslot == m[DSLOT_W-1:0])) begin
        if (held_q[m] == {1'b0, ul_push_valid && (ul_push_slot == m[DSLOT_W-1:0])})
          first_desc_q[m] <= sc_dc_load_desc;
        else second_desc_q[m] <= sc_dc_load_desc;
      end
    end
  end

  wire push_held = held_q[ul_push_slot] != 2'd0;
  wire [DESC_W-1:0] push_first = first_desc_q[ul_push_slot];
  wire [1:0] held_at_load = held_q[sc_dc_load_dslot] -
      {1'b0, ul_push_valid && (ul_push_slot == sc_dc_load_dslot)};

  // every push belongs to a load, the oldest of its slot
  unload_once_per_load :
  assert property (@(posedge clk) disable iff (!on)
      !ul_push_valid || (push_held && (ul_push_desc == push_first)));

  // A load lands on a slot whose previous codeword was pushed, or whose push
  // is already due, so no codeword is left behind.
  load_after_push :
  assert property (@(posedge clk) disable iff (!on)
      !sc_dc_load_valid || (held_at_load == 2'd0) ||
      ((held_at_load == 2'd1) && ul_due[sc_dc_load_dslot]));

  // A codeword whose push is due counts as unloaded, so a slot holds one
  // codeword that is not, and a push falls due only for a held codeword.
  reg [DEC_SLOTS-1:0] holds_too_many;

  always @(*) begin
    for (int m = 0; m < DEC_SLOTS; m = m + 1) begin
      holds_too_many[m] = ul_due[m] ? (held_q[m] != 2'd1) && (held_q[m] != 2'd2) : held_q[m] > 2'd1;
    end
  end

  one_codeword_per_slot :
  assert property (@(posedge clk) disable iff (!on) holds_too_many == {DEC_SLOTS{1'b0}});

  // Push budget of each held codeword, in cycles. A slot plans one row per
  // turn, every DEC_SLOTS cycles, so each iteration that the scheduler lets
  // run adds DEC_SLOTS * M_b. On top of that come 3 cycles for the previous
  // codeword's due push and the move to run, 10 from a row's plan to the
  // scheduler's decision (three pre-stages, five stages, the boundary and the
  // decision), and DEC_SLOTS * DEC_SLOTS for a push that yields: an abort push
  // waits for its slot's turn and gives way to the push of every other slot.
  // Cycles in which the codeword's load has not reported done, or in which
  // unload still holds the slot queued or reads it, are not counted, because
  // load and unload are outside the slot control.
  localparam BUDGET_W = 13;
  localparam [BUDGET_W-1:0] PUSH_SLACK = 3 + 10 + DEC_SLOTS * DEC_SLOTS;

  wire [ROW_W-1:0] load_rows = ct_slot_mb[load_cslot*ROW_W+:ROW_W];
  localparam [BUDGET_W-1:0] TURN = DEC_SLOTS;

  wire [BUDGET_W-1:0] load_iteration = {{(BUDGET_W - ROW_W) {1'b0}}, load_rows} * TURN;

  reg [DEC_SLOTS-1:0] loading_q;
  reg [BUDGET_W-1:0] iteration_q[0:DEC_SLOTS-1];
  reg [BUDGET_W-1:0] budget_q[0:DEC_SLOTS-1];
  reg [BUDGET_W-1:0] due_budget_q[0:DEC_SLOTS-1];
  reg [DEC_SLOTS-1:0] waiting;
  reg [DEC_SLOTS-1:0] overdue;

  always @(*) begin
    for (int m = 0; m < DEC_SLOTS; m = m + 1) begin
      waiting[m] = loading_q[m] || ul_queued[m] || (ul_reading && (ul_slot == m[DSLOT_W-1:0]));
      overdue[m] = ((held_q[m] != 2'd0) && (budget_q[m] == {BUDGET_W{1'b0}})) ||
          ((held_q[m] == 2'd2) && (due_budget_q[m] == {BUDGET_W{1'b0}}));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loading_q <= {DEC_SLOTS{1'b0}};
      for (int m = 0; m < DEC_SLOTS; m = m + 1) begin
        iteration_q[m]  <= {BUDGET_W{1'b0}};
        budget_q[m]     <= {BUDGET_W{1'b0}};
        due_budget_q[m] <= {BUDGET_W{1'b0}};
      end
    end else begin
      for (int m = 0; m < DEC_SLOTS; m = m + 1) begin
        if (ld_done_valid && (ld_done_slot == m[DSLOT_W-1:0])) loading_q[m] <= 1'b0;
        if (due_budget_q[m] != {BUDGET_W{1'b0}}) due_budget_q[m] <= due_budget_q[m] - 1'b1;

        if (sc_dc_load_valid && (sc_dc_load_dslot == m[DSLOT_W-1:0])) begin
          // a codeword left behind with its push due keeps its own budget
          if (held_at_load == 2'd1) due_budget_q[m] <= budget_q[m] - 1'b1;
          loading_q[m] <= 1'b1;
          iteration_q[m] <= load_iteration;
          budget_q[m] <= load_iteration + PUSH_SLACK;
        end else if (sc_dc_dec_valid && !sc_dc_dec_stop && (sc_dc_dec_dslot == m[DSLOT_W-1:0])) begin
          budget_q[m] <= budget_q[m] + iteration_q[m] - {{(BUDGET_W - 1) {1'b0}}, !waiting[m]};
        end else if (!waiting[m] && (budget_q[m] != {BUDGET_W{1'b0}})) begin
          budget_q[m] <= budget_q[m] - 1'b1;
        end
      end
    end
  end

  // Every held codeword is pushed within its budget. Without a continue the
  // budget of a load is DEC_SLOTS * M_b + PUSH_SLACK, and with the
  // scheduler's cap every load is pushed within DEC_SLOTS * M_b * SC_CAP +
  // PUSH_SLACK counted cycles.
  push_within_budget :
  assert property (@(posedge clk) disable iff (!on) overdue == {DEC_SLOTS{1'b0}});

  // a slot's rows come every fourth cycle, and so do its boundaries
  reg [DSLOT_W-1:0] bnd_slot_q[0:2];
  reg [2:0] bnd_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bnd_valid_q <= 3'd0;
      for (int i = 0; i < 3; i = i + 1) bnd_slot_q[i] <= {DSLOT_W{1'b0}};
    end else begin
      bnd_valid_q <= {bnd_valid_q[1:0], dc_sc_bnd_valid};
      bnd_slot_q[0] <= dc_sc_bnd_dslot;
      for (int i = 1; i < 3; i = i + 1) bnd_slot_q[i] <= bnd_slot_q[i-1];
    end
  end

  boundaries_four_apart :
  assert property (@(posedge clk) disable iff (!on)
      !dc_sc_bnd_valid || !((bnd_valid_q[0] && (bnd_slot_q[0] == dc_sc_bnd_dslot)) ||
      (bnd_valid_q[1] && (bnd_slot_q[1] == dc_sc_bnd_dslot)) ||
      (bnd_valid_q[2] && (bnd_slot_q[2] == dc_sc_bnd_dslot))));

endmodule

bind nh_dc_ctl nh_dc_ctl_sva #(
    .ZMAX(ZMAX)
) u_dc_ctl_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .sc_dc_load_valid(sc_dc_load_valid),
    .sc_dc_load_dslot(sc_dc_load_dslot),
    .sc_dc_load_desc (sc_dc_load_desc),
    .load_cslot      (load_cslot),
    .ct_slot_mb      (ct_slot_mb),
    .dc_sc_bnd_valid (dc_sc_bnd_valid),
    .dc_sc_bnd_dslot (dc_sc_bnd_dslot),
    .sc_dc_dec_valid (sc_dc_dec_valid),
    .sc_dc_dec_dslot (sc_dc_dec_dslot),
    .sc_dc_dec_stop  (sc_dc_dec_stop),
    .ld_done_valid   (ld_done_valid),
    .ld_done_slot    (ld_done_slot),
    .ld_we           (ld_we),
    .ld_slot         (ld_slot),
    .p1_valid        (p1_valid),
    .p1_slot         (p1_slot),
    .issue_rot       (issue_rot),
    .ul_push_valid   (ul_push_valid),
    .ul_push_slot    (ul_push_slot),
    .ul_push_desc    (ul_push_desc),
    .ul_due          (ul_due),
    .ul_queued       (ul_queued),
    .ul_reading      (ul_reading),
    .ul_slot         (ul_slot)
);
