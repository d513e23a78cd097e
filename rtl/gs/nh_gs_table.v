// Burst table of the grant sequencer. The grant snapshot of every tag sits in a
// single-port RAM that is written at commit and read once, when the grant
// becomes the queue head. What reorder and the abort broadcast look up at any
// time (ONU, burst number, count, code slot) is also kept per tag in flops. An
// entry is free again once reorder has released it, the line is done with the
// burst and no abort of it waits, and the table finds the next free tag in two
// registered steps. It returns the code slot use of every released burst.
module nh_gs_table #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    commit_valid,
    commit_tag,
    commit_words,
    commit_onu,
    commit_burst,
    commit_count,
    commit_cslot,
    commit_delim,
    commit_delim_len,
    commit_max_err,
    commit_window,
    commit_n,
    commit_k,
    commit_punct,
    commit_short,
    commit_short_last,
    late_valid,
    late_tag,
    co_gs_evt_valid,
    co_gs_evt_tag,
    co_ig_valid,
    co_ig_last,
    co_ig_tag,
    gs_tag_aborted,
    abort_hold,
    table_alloc,
    table_records,
    table_freed,
    table_full,
    table_entries,
    table_free_valid,
    table_free_tag,
    fetch_valid,
    fetch_tag,
    head_words,
    head_onu,
    head_burst,
    head_count,
    head_cslot,
    head_delim,
    head_delim_len,
    head_max_err,
    head_window,
    head_n,
    head_k,
    head_punct,
    head_short,
    head_short_last,
    abort_tag,
    abort_onu,
    ro_gs_rd_tag,
    gs_ro_rd_onu,
    gs_ro_rd_burst,
    gs_ro_rd_count,
    gs_ro_rd_cslot,
    ro_gs_release_valid,
    ro_gs_release_tag,
    accept_giveback_valid,
    accept_giveback_slot,
    gs_ct_release_valid,
    gs_ct_release_slot
);

  `include "nh_defs.vh"

  localparam GROUP_W = 3;
  localparam GROUPS = BT_DEPTH >> GROUP_W;
  localparam GROUP_SEL_W = TAG_W - GROUP_W;
  localparam USES_W = BTCNT_W + 1;

  // entry layout
  localparam E_ONU = 0;
  localparam E_BURST = E_ONU + ONU_W;
  localparam E_COUNT = E_BURST + BURST_W;
  localparam E_CSLOT = E_COUNT + IDX_W;
  localparam E_WORDS = E_CSLOT + CSLOT_W;
  localparam E_DELIM = E_WORDS + WNUM_W;
  localparam E_LEN = E_DELIM + 64;
  localparam E_MAXERR = E_LEN + PRF_LEN_W;
  localparam E_WIN = E_MAXERR + PRF_LEN_W;
  localparam E_N = E_WIN + PRF_WIN_W;
  localparam E_K = E_N + CW_W;
  localparam E_PUNCT = E_K + CW_W;
  localparam E_SHORT = E_PUNCT + PRF_CUT_W;
  localparam E_SLAST = E_SHORT + PRF_CUT_W;
  localparam ENTRY_W = E_SLAST + CW_W;
  localparam RO_W = E_WORDS;

  input wire clk;
  input wire rst_n;
  input wire commit_valid;
  input wire [TAG_W-1:0] commit_tag;
  input wire [WNUM_W-1:0] commit_words;
  input wire [ONU_W-1:0] commit_onu;
  input wire [BURST_W-1:0] commit_burst;
  input wire [IDX_W-1:0] commit_count;
  input wire [CSLOT_W-1:0] commit_cslot;
  input wire [63:0] commit_delim;
  input wire [PRF_LEN_W-1:0] commit_delim_len;
  input wire [PRF_LEN_W-1:0] commit_max_err;
  input wire [PRF_WIN_W-1:0] commit_window;
  input wire [CW_W-1:0] commit_n;
  input wire [CW_W-1:0] commit_k;
  input wire [PRF_CUT_W-1:0] commit_punct;
  input wire [PRF_CUT_W-1:0] commit_short;
  input wire [CW_W-1:0] commit_short_last;
  input wire late_valid;
  input wire [TAG_W-1:0] late_tag;
  input wire co_gs_evt_valid;
  input wire [TAG_W-1:0] co_gs_evt_tag;
  input wire co_ig_valid;
  input wire co_ig_last;
  input wire [TAG_W-1:0] co_ig_tag;
  input wire [BT_DEPTH-1:0] gs_tag_aborted;
  input wire [BT_DEPTH-1:0] abort_hold;
  output reg [BT_DEPTH-1:0] table_alloc;
  output reg [BT_DEPTH-1:0] table_records;
  output wire [BT_DEPTH-1:0] table_freed;
  output wire table_full;
  output reg [BTCNT_W-1:0] table_entries;
  output reg table_free_valid;
  output reg [TAG_W-1:0] table_free_tag;
  input wire fetch_valid;
  input wire [TAG_W-1:0] fetch_tag;
  output wire [WNUM_W-1:0] head_words;
  output wire [ONU_W-1:0] head_onu;
  output wire [BURST_W-1:0] head_burst;
  output wire [IDX_W-1:0] head_count;
  output wire [CSLOT_W-1:0] head_cslot;
  output wire [63:0] head_delim;
  output wire [PRF_LEN_W-1:0] head_delim_len;
  output wire [PRF_LEN_W-1:0] head_max_err;
  output wire [PRF_WIN_W-1:0] head_window;
  output wire [CW_W-1:0] head_n;
  output wire [CW_W-1:0] head_k;
  output wire [PRF_CUT_W-1:0] head_punct;
  output wire [PRF_CUT_W-1:0] head_short;
  output wire [CW_W-1:0] head_short_last;
  input wire [TAG_W-1:0] abort_tag;
  output wire [ONU_W-1:0] abort_onu;
  input wire [TAG_W-1:0] ro_gs_rd_tag;
  output reg [ONU_W-1:0] gs_ro_rd_onu;
  output reg [BURST_W-1:0] gs_ro_rd_burst;
  output reg [IDX_W-1:0] gs_ro_rd_count;
  output reg [CSLOT_W-1:0] gs_ro_rd_cslot;
  input wire ro_gs_release_valid;
  input wire [TAG_W-1:0] ro_gs_release_tag;
  input wire accept_giveback_valid;
  input wire [CSLOT_W-1:0] accept_giveback_slot;
  output reg gs_ct_release_valid;
  output reg [CSLOT_W-1:0] gs_ct_release_slot;

  genvar i;
  integer g;
  integer b;
  integer s;

  // snapshot RAM
  wire [ENTRY_W-1:0] commit_entry;

  assign commit_entry[E_ONU+:ONU_W] = commit_onu;
  assign commit_entry[E_BURST+:BURST_W] = commit_burst;
  assign commit_entry[E_COUNT+:IDX_W] = commit_count;
  assign commit_entry[E_CSLOT+:CSLOT_W] = commit_cslot;
  assign commit_entry[E_WORDS+:WNUM_W] = commit_words;
  assign commit_entry[E_DELIM+:64] = commit_delim;
  assign commit_entry[E_LEN+:PRF_LEN_W] = commit_delim_len;
  assign commit_entry[E_MAXERR+:PRF_LEN_W] = commit_max_err;
  assign commit_entry[E_WIN+:PRF_WIN_W] = commit_window;
  assign commit_entry[E_N+:CW_W] = commit_n;
  assign commit_entry[E_K+:CW_W] = commit_k;
  assign commit_entry[E_PUNCT+:PRF_CUT_W] = commit_punct;
  assign commit_entry[E_SHORT+:PRF_CUT_W] = commit_short;
  assign commit_entry[E_SLAST+:CW_W] = commit_short_last;

  wire [ENTRY_W-1:0] snap_rdata;

  nh_ram_sp #(
      .DEPTH(BT_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_snap (
      .clk  (clk),
      .ce   (commit_valid || fetch_valid),
      .we   (commit_valid),
      .addr (commit_valid ? commit_tag : fetch_tag),
      .wdata(commit_entry),
      .rdata(snap_rdata)
  );

  // The head uses the RAM output in the cycle after a fetch and a copy of it
  // later on, so nothing depends on the RAM holding its output.
  reg snap_fresh_q;
  reg [ENTRY_W-1:0] snap_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) snap_fresh_q <= 1'b0;
    else snap_fresh_q <= fetch_valid;
  end

  always @(posedge clk) begin
    if (snap_fresh_q) snap_hold_q <= snap_rdata;
  end

  wire [ENTRY_W-1:0] head_entry = snap_fresh_q ? snap_rdata : snap_hold_q;

  assign head_onu = head_entry[E_ONU+:ONU_W];
  assign head_burst = head_entry[E_BURST+:BURST_W];
  assign head_count = head_entry[E_COUNT+:IDX_W];
  assign head_cslot = head_entry[E_CSLOT+:CSLOT_W];
  assign head_words = head_entry[E_WORDS+:WNUM_W];
  assign head_delim = head_entry[E_DELIM+:64];
  assign head_delim_len = head_entry[E_LEN+:PRF_LEN_W];
  assign head_max_err = head_entry[E_MAXERR+:PRF_LEN_W];
  assign head_window = head_entry[E_WIN+:PRF_WIN_W];
  assign head_n = head_entry[E_N+:CW_W];
  assign head_k = head_entry[E_K+:CW_W];
  assign head_punct = head_entry[E_PUNCT+:PRF_CUT_W];
  assign head_short = head_entry[E_SHORT+:PRF_CUT_W];
  assign head_short_last = head_entry[E_SLAST+:CW_W];

  // per tag lookups in flops
  wire [BT_DEPTH*RO_W-1:0] ro_entries;
  wire [BT_DEPTH*ONU_W-1:0] onu_entries;
  wire [BT_DEPTH*CSLOT_W-1:0] cslot_entries;

  for (i = 0; i < BT_DEPTH; i = i + 1) begin : g_entry
    localparam [TAG_W-1:0] TAG = i;

    reg [RO_W-1:0] entry_q;

    always @(posedge clk) begin
      if (commit_valid && (commit_tag == TAG)) entry_q <= commit_entry[RO_W-1:0];
    end

    assign ro_entries[i*RO_W+:RO_W] = entry_q;
    assign onu_entries[i*ONU_W+:ONU_W] = entry_q[E_ONU+:ONU_W];
    assign cslot_entries[i*CSLOT_W+:CSLOT_W] = entry_q[E_CSLOT+:CSLOT_W];
  end

  // abort broadcast read
  nh_gs_mux #(
      .WIDTH(ONU_W),
      .SEL_W(TAG_W)
  ) u_abort_mux (
      .data(onu_entries),
      .sel (abort_tag),
      .out (abort_onu)
  );

  // reorder read port
  wire [RO_W-1:0] ro_entry;

  nh_gs_mux #(
      .WIDTH(RO_W),
      .SEL_W(TAG_W)
  ) u_ro_mux (
      .data(ro_entries),
      .sel (ro_gs_rd_tag),
      .out (ro_entry)
  );

  always @(posedge clk) begin
    gs_ro_rd_onu   <= ro_entry[E_ONU+:ONU_W];
    gs_ro_rd_burst <= ro_entry[E_BURST+:BURST_W];
    gs_ro_rd_count <= ro_entry[E_COUNT+:IDX_W];
    gs_ro_rd_cslot <= ro_entry[E_CSLOT+:CSLOT_W];
  end

  // allocation
  // The line lets go of a burst once the correlator can no longer name it:
  // after its last payload word, its miss or collision event, its late pop, or
  // its abort, since the correlator drops an aborted burst at once. Reorder
  // can let go first, when a short burst is delivered while padding arrives.
  wire [BT_DEPTH-1:0] one = {{(BT_DEPTH - 1) {1'b0}}, 1'b1};
  wire [BT_DEPTH-1:0] commit_hot = commit_valid ? (one << commit_tag) : {BT_DEPTH{1'b0}};
  wire [BT_DEPTH-1:0] release_hot = ro_gs_release_valid ? (one << ro_gs_release_tag) : {BT_DEPTH{1'b0}};
  wire [BT_DEPTH-1:0] late_hot = late_valid ? (one << late_tag) : {BT_DEPTH{1'b0}};
  wire [BT_DEPTH-1:0] event_hot = co_gs_evt_valid ? (one << co_gs_evt_tag) : {BT_DEPTH{1'b0}};
  wire [BT_DEPTH-1:0] last_hot = (co_ig_valid && co_ig_last) ? (one << co_ig_tag) : {BT_DEPTH{1'b0}};
  wire [BT_DEPTH-1:0] line_end = late_hot | event_hot | last_hot | gs_tag_aborted;

  reg [BT_DEPTH-1:0] line_q;

  assign table_freed = table_alloc & ~table_records & ~line_q & ~abort_hold;

  wire [BT_DEPTH-1:0] alloc_next = (table_alloc & ~table_freed) | commit_hot;

  // entries in use
  // The count follows the entries freed this cycle, which come from flops,
  // and takes the commit as a late carry, because a count of alloc_next would
  // put the grant port's acceptance in front of a 128-bit popcount.
  reg [GROUP_W:0] group_count[0:GROUPS-1];
  reg [BTCNT_W-1:0] freed_count;
  wire [BTCNT_W-1:0] entries_next = table_entries - freed_count + {{(BTCNT_W - 1) {1'b0}}, commit_valid};

  always @* begin
    freed_count = {BTCNT_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_count[g] = {(GROUP_W + 1) {1'b0}};
      for (b = 0; b < (1 << GROUP_W); b = b + 1) begin
        group_count[g] = group_count[g] + {{GROUP_W{1'b0}}, table_freed[g*(1<<GROUP_W)+b]};
      end
      freed_count = freed_count + {{(BTCNT_W - GROUP_W - 1) {1'b0}}, group_count[g]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_alloc   <= {BT_DEPTH{1'b0}};
      table_records <= {BT_DEPTH{1'b0}};
      line_q        <= {BT_DEPTH{1'b0}};
      table_entries <= {BTCNT_W{1'b0}};
    end else begin
      table_alloc   <= alloc_next;
      table_records <= (table_records & ~release_hot) | commit_hot;
      line_q        <= (line_q & ~line_end) | commit_hot;
      table_entries <= entries_next;
    end
  end

  assign table_full = (table_entries == BT_DEPTH);

  // free tag search, first free entry of each group of eight, then first group
  // The result is two cycles old, which is safe because only a commit takes an
  // entry and commits are far more than two cycles apart.
  reg [GROUPS-1:0] group_free_q;
  reg [GROUPS*GROUP_W-1:0] group_first_q;
  reg [GROUPS-1:0] group_free;
  reg [GROUPS*GROUP_W-1:0] group_first;
  reg free_found;
  reg [TAG_W-1:0] free_tag;

  always @* begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_free[g] = 1'b0;
      group_first[g*GROUP_W+:GROUP_W] = {GROUP_W{1'b0}};
      for (b = (1 << GROUP_W) - 1; b >= 0; b = b - 1) begin
        if (!table_alloc[g*(1<<GROUP_W)+b]) begin
          group_free[g] = 1'b1;
          group_first[g*GROUP_W+:GROUP_W] = b[GROUP_W-1:0];
        end
      end
    end
  end

  always @* begin
    free_found = 1'b0;
    free_tag   = {TAG_W{1'b0}};
    for (g = GROUPS - 1; g >= 0; g = g - 1) begin
      if (group_free_q[g]) begin
        free_found = 1'b1;
        free_tag   = {g[GROUP_SEL_W-1:0], group_first_q[g*GROUP_W+:GROUP_W]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_free_q <= {GROUPS{1'b0}};
      table_free_valid <= 1'b0;
    end else begin
      group_free_q <= group_free;
      table_free_valid <= free_found;
    end
  end

  always @(posedge clk) begin
    group_first_q  <= group_first;
    table_free_tag <= free_tag;
  end

  // code slot uses to give back
  // Releases from reorder and uses given back by rejected grants can meet in a
  // cycle, so each code slot counts its pending returns and one leaves per cycle.
  reg release_s1_q;
  reg [CSLOT_W-1:0] release_slot_s1_q;
  wire [CSLOT_W-1:0] release_slot;

  nh_gs_mux #(
      .WIDTH(CSLOT_W),
      .SEL_W(TAG_W)
  ) u_cslot_mux (
      .data(cslot_entries),
      .sel (ro_gs_release_tag),
      .out (release_slot)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_s1_q <= 1'b0;
    else release_s1_q <= ro_gs_release_valid;
  end

  always @(posedge clk) begin
    release_slot_s1_q <= release_slot;
  end

  reg [CSLOT_N*USES_W-1:0] uses_q;
  reg take;
  reg [CSLOT_W-1:0] take_slot;

  always @* begin
    take = 1'b0;
    take_slot = {CSLOT_W{1'b0}};
    for (s = CSLOT_N - 1; s >= 0; s = s - 1) begin
      if (uses_q[s*USES_W+:USES_W] != {USES_W{1'b0}}) begin
        take = 1'b1;
        take_slot = s[CSLOT_W-1:0];
      end
    end
  end

  for (i = 0; i < CSLOT_N; i = i + 1) begin : g_uses
    localparam [CSLOT_W-1:0] SLOT = i;

    wire from_release = release_s1_q && (release_slot_s1_q == SLOT);
    wire from_reject = accept_giveback_valid && (accept_giveback_slot == SLOT);
    wire to_table = take && (take_slot == SLOT);

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        uses_q[i*USES_W+:USES_W] <= {USES_W{1'b0}};
      end else begin
        uses_q[i*USES_W+:USES_W] <= uses_q[i*USES_W+:USES_W]
            + {{(USES_W - 1) {1'b0}}, from_release}
            + {{(USES_W - 1) {1'b0}}, from_reject}
            - {{(USES_W - 1) {1'b0}}, to_table};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gs_ct_release_valid <= 1'b0;
      gs_ct_release_slot  <= {CSLOT_W{1'b0}};
    end else begin
      gs_ct_release_valid <= take;
      gs_ct_release_slot  <= take_slot;
    end
  end

endmodule
