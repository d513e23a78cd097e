// Scheduler proof: nh_sc, its bound checker and the promises of its neighbours
module nh_sc_fv #(
    parameter ZMAX = 16
) (
    input wire clk,
    input wire rst_n,
    input wire ig_sc_head_valid,
    input wire [2:0] ig_sc_head_slot,
    input wire [112:0] ig_sc_head_cwd,
    input wire [3:0] ig_sc_level,
    input wire [127:0] gs_tag_aborted,
    input wire dc_ig_release_valid,
    input wire [2:0] dc_ig_release_slot,
    input wire [3:0] dc_sc_slot_free,
    input wire dc_sc_bnd_valid,
    input wire [1:0] dc_sc_bnd_dslot,
    input wire [5:0] dc_sc_bnd_iters,
    input wire dc_sc_bnd_clean,
    input wire ro_sc_desc_avail,
    input wire [5:0] ro_sc_next_desc,
    input wire [7:0] ro_sc_pages_free,
    input wire [5:0] rg_sc_floor,
    input wire [5:0] rg_sc_cap,
    input wire [11:0] rg_sc_pool_credit,
    input wire [15:0] rg_sc_pool_max,
    input wire [3:0] rg_sc_soft_mark,
    input wire [3:0] rg_sc_high_mark,
    input wire [5:0] rg_sc_quantum
);

  `include "nh_defs.vh"

  wire sc_ig_admit;
  wire sc_dc_load_valid;
  wire [DSLOT_W-1:0] sc_dc_load_dslot;
  wire [ISLOT_W-1:0] sc_dc_load_islot;
  wire [CWD_W-1:0] sc_dc_load_cwd;
  wire [DESC_W-1:0] sc_dc_load_desc;
  wire sc_dc_dec_valid;
  wire [DSLOT_W-1:0] sc_dc_dec_dslot;
  wire sc_dc_dec_stop;
  wire sc_dc_dec_last;
  wire sc_ro_alloc_valid;
  wire [CWD_W-1:0] sc_ro_alloc_cwd;
  wire [CWPAGE_W:0] sc_ro_alloc_pages;
  wire [15:0] sc_rg_pool_level;

  nh_sc #(
      .ZMAX(ZMAX)
  ) u_sc (
      .clk                (clk),
      .rst_n              (rst_n),
      .ig_sc_head_valid   (ig_sc_head_valid),
      .ig_sc_head_slot    (ig_sc_head_slot[ISLOT_W-1:0]),
      .ig_sc_head_cwd     (ig_sc_head_cwd),
      .ig_sc_level        (ig_sc_level),
      .sc_ig_admit        (sc_ig_admit),
      .gs_tag_aborted     (gs_tag_aborted[BT_DEPTH-1:0]),
      .dc_sc_slot_free    (dc_sc_slot_free),
      .sc_dc_load_valid   (sc_dc_load_valid),
      .sc_dc_load_dslot   (sc_dc_load_dslot),
      .sc_dc_load_islot   (sc_dc_load_islot),
      .sc_dc_load_cwd     (sc_dc_load_cwd),
      .sc_dc_load_desc    (sc_dc_load_desc),
      .dc_ig_release_valid(dc_ig_release_valid),
      .dc_ig_release_slot (dc_ig_release_slot[ISLOT_W-1:0]),
      .dc_sc_bnd_valid    (dc_sc_bnd_valid),
      .dc_sc_bnd_dslot    (dc_sc_bnd_dslot),
      .dc_sc_bnd_iters    (dc_sc_bnd_iters),
      .dc_sc_bnd_clean    (dc_sc_bnd_clean),
      .sc_dc_dec_valid    (sc_dc_dec_valid),
      .sc_dc_dec_dslot    (sc_dc_dec_dslot),
      .sc_dc_dec_stop     (sc_dc_dec_stop),
      .sc_dc_dec_last     (sc_dc_dec_last),
      .ro_sc_desc_avail   (ro_sc_desc_avail),
      .ro_sc_next_desc    (ro_sc_next_desc[DESC_W-1:0]),
      .ro_sc_pages_free   (ro_sc_pages_free[PCNT_W-1:0]),
      .sc_ro_alloc_valid  (sc_ro_alloc_valid),
      .sc_ro_alloc_cwd    (sc_ro_alloc_cwd),
      .sc_ro_alloc_pages  (sc_ro_alloc_pages),
      .rg_sc_floor        (rg_sc_floor),
      .rg_sc_cap          (rg_sc_cap),
      .rg_sc_pool_credit  (rg_sc_pool_credit),
      .rg_sc_pool_max     (rg_sc_pool_max),
      .rg_sc_soft_mark    (rg_sc_soft_mark),
      .rg_sc_high_mark    (rg_sc_high_mark),
      .rg_sc_quantum      (rg_sc_quantum),
      .sc_rg_pool_level   (sc_rg_pool_level)
  );

  // reset in the first cycle only
  reg started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @* begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // decoder slots from a load until the decision that stops or announces
  // them, and the cycles since each one's last boundary
  reg [DEC_SLOTS-1:0] decoding_q;
  reg [1:0] since_bnd_q[0:DEC_SLOTS-1];
  integer m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoding_q <= {DEC_SLOTS{1'b0}};
      for (m = 0; m < DEC_SLOTS; m = m + 1) since_bnd_q[m] <= 2'd3;
    end else begin
      for (m = 0; m < DEC_SLOTS; m = m + 1) begin
        if (since_bnd_q[m] != 2'd3) since_bnd_q[m] <= since_bnd_q[m] + 2'd1;
        if (dc_sc_bnd_valid && (dc_sc_bnd_dslot == m)) since_bnd_q[m] <= 2'd0;
        if (sc_dc_dec_valid && (sc_dc_dec_dslot == m) && (sc_dc_dec_stop || sc_dc_dec_last))
          decoding_q[m] <= 1'b0;
        if (sc_dc_load_valid && (sc_dc_load_dslot == m)) decoding_q[m] <= 1'b1;
      end
    end
  end

  // aborted slots, seen one cycle late as the decoder does, and loads whose
  // ingest slot is not yet released
  wire [DEC_SLOTS-1:0] aborted = u_sc.u_sc_sva.aborted_q;
  wire [DEC_SLOTS-1:0] loading = u_sc.u_sc_sva.loading_q;
  wire [DEC_SLOTS-1:0] load_hot = sc_dc_load_valid ? (4'd1 << sc_dc_load_dslot) : 4'd0;
  reg [DEC_SLOTS-1:0] aborted_late_q;
  wire [DEC_SLOTS-1:0] ending = (sc_dc_dec_valid && (sc_dc_dec_stop || sc_dc_dec_last)) ?
      (4'd1 << sc_dc_dec_dslot) : 4'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) aborted_late_q <= {DEC_SLOTS{1'b0}};
    else aborted_late_q <= aborted & ~load_hot;
  end

  // The decoder offers only a slot that does not decode or whose burst was
  // aborted, and never one whose load has not released its ingest slot. It
  // reports a boundary only for a slot that decodes and has released, not
  // after a stop, an announced last iteration or an abort, and not in the
  // cycle of its load. A slot's rows come every fourth cycle, so its
  // boundaries are at least four cycles apart. A release names the ingest
  // slot of a load in flight, at any time from the cycle after its command.
  always @* begin
    if (rst_n) begin
      assume ((dc_sc_slot_free & decoding_q & ~aborted & ~ending) == {DEC_SLOTS{1'b0}});
      assume ((dc_sc_slot_free & loading) == {DEC_SLOTS{1'b0}});
      if (dc_ig_release_valid) assume (|u_sc.u_sc_sva.released);
    end
    if (dc_sc_bnd_valid) begin
      assume (decoding_q[dc_sc_bnd_dslot] && !aborted_late_q[dc_sc_bnd_dslot]);
      assume (!loading[dc_sc_bnd_dslot]);
      assume (!(sc_dc_load_valid && (sc_dc_load_dslot == dc_sc_bnd_dslot)));
      assume (since_bnd_q[dc_sc_bnd_dslot] == 2'd3);
    end
  end

  // Reorder hands out descriptors and pages to the scheduler's allocation
  // only, so what it offered in the decision cycle is still there for the
  // command.
  reg alloc_q;
  reg desc_avail_q;
  reg [PCNT_W-1:0] pages_free_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= 1'b0;
      desc_avail_q <= 1'b0;
      pages_free_q <= {PCNT_W{1'b0}};
    end else begin
      alloc_q <= sc_ro_alloc_valid;
      desc_avail_q <= ro_sc_desc_avail;
      pages_free_q <= ro_sc_pages_free[PCNT_W-1:0];
    end
  end

  always @* begin
    if (rst_n && !alloc_q) begin
      if (desc_avail_q) assume (ro_sc_desc_avail);
      assume (ro_sc_pages_free[PCNT_W-1:0] >= pages_free_q);
    end
  end

  // reachable cases, so that the assumptions above leave room for traffic
  always @(posedge clk) begin
    if (rst_n) begin
      cover (sc_dc_dec_valid && !sc_dc_dec_stop && !sc_dc_dec_last && (sc_rg_pool_level != 0));
      cover (sc_dc_dec_last);
      cover (|u_sc.slot_marked_q);
      cover (|(u_sc.slot_marked_q & loading));
      cover (dc_ig_release_valid && u_sc.high_water);
      cover (sc_dc_dec_valid && sc_dc_dec_stop && u_sc.u_sc_sva.bnd_floor_q && !u_sc.u_sc_sva.bnd_clean_q);
    end
  end

endmodule
