// Code table.
// Two code slots of base graph rows live in one 1r1w RAM that the decoder
// reads every cycle. Firmware fills a slot through the APB window: a row is
// staged in CT_ROW and copied by a write-row command, and a commit checks the
// whole slot. Every access is answered three cycles after its request, which
// is registered, checked in the next cycle and applied in the one after.
module nh_ct #(
    parameter ZMAX = 64
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         rg_ct_req,
    input  wire         rg_ct_write,
    input  wire [ 11:0] rg_ct_addr,
    input  wire [ 31:0] rg_ct_wdata,
    output reg          ct_rg_ack,
    output reg  [ 31:0] ct_rg_rdata,
    output reg          ct_rg_err,
    output reg          ct_rg_refused,
    input  wire         gs_ct_acquire_valid,
    input  wire         gs_ct_acquire_slot,
    input  wire         gs_ct_release_valid,
    input  wire         gs_ct_release_slot,
    output wire [  1:0] ct_slot_valid,
    output wire [ 31:0] ct_slot_n,
    output wire [ 31:0] ct_slot_k,
    output wire [  7:0] ct_slot_zlog,
    output wire [  7:0] ct_slot_mb,
    output wire [ 13:0] ct_slot_nb,
    input  wire         dc_ct_rd_valid,
    input  wire         dc_ct_rd_slot,
    input  wire [  3:0] dc_ct_rd_row,
    output wire [ 63:0] ct_dc_row_en,
    output wire [511:0] ct_dc_row_shift
);

  `include "nh_defs.vh"

  localparam USE_W = 8;
  localparam WEIGHT_W = 7;
  localparam ROW_BITS = NB_MAX * SHIFT_W + NB_MAX;
  localparam RAM_DEPTH = CSLOT_N << ROW_W;

  // window addresses, byte offsets from 0x400
  localparam [CT_AW-1:0] ADDR_CMD = 12'h000;
  localparam [CT_AW-1:0] ADDR_STATUS = 12'h004;
  localparam [CT_AW-1:0] ADDR_GEOM0 = 12'h010;
  localparam [CT_AW-1:0] ADDR_GEOM1 = 12'h014;
  localparam [CT_AW-1:0] ADDR_ROW = 12'h100;

  localparam [1:0] CMD_OPEN = 2'd1;
  localparam [1:0] CMD_COMMIT = 2'd2;
  localparam [1:0] CMD_WRITE_ROW = 2'd3;

  // CT_CMD and CT_GEOM fields
  localparam CMD_SLOT_BIT = 4;
  localparam CMD_ROW_LSB = 8;
  localparam GEOM_MB_LSB = 0;
  localparam GEOM_NB_LSB = 8;
  localparam GEOM_ZLOG_LSB = 16;
  localparam ROW_EN_BIT = 8;

  localparam [ZLOG_W-1:0] ZLOG_TOP = ZLOG_MAX[ZLOG_W-1:0];

  genvar b, s, r;

  // request register
  reg req_s1;
  reg write_s1;
  reg [CT_AW-1:0] addr_s1;
  reg [APB_DW-1:0] wdata_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_s1 <= 1'b0;
    else req_s1 <= rg_ct_req;
  end

  wire unused_addr_bits = ^rg_ct_addr[1:0];

  always @(posedge clk) begin
    if (rg_ct_req) begin
      write_s1 <= rg_ct_write;
      addr_s1  <= {rg_ct_addr[CT_AW-1:2], 2'b00};
      wdata_s1 <= rg_ct_wdata;
    end
  end

  // slot state
  reg [CSLOT_N-1:0] valid_q;
  reg [CSLOT_N-1:0] open_q;
  reg [USE_W-1:0] uses_q[0:CSLOT_N-1];
  reg [ROW_W-1:0] mb_q[0:CSLOT_N-1];
  reg [NB_W-1:0] nb_q[0:CSLOT_N-1];
  reg [ZLOG_W-1:0] zlog_q[0:CSLOT_N-1];
  reg [CW_W-1:0] n_q[0:CSLOT_N-1];
  reg [CW_W-1:0] k_q[0:CSLOT_N-1];
  reg [MB_MAX-1:0] written_q[0:CSLOT_N-1];

  // Row summaries taken at write-row time, so that a commit checks all rows
  // at once without reading the RAM back.
  reg [MB_MAX-1:0] weight_ok_q[0:CSLOT_N-1];
  reg [COL_W-1:0] top_col_q[0:CSLOT_N-1][0:MB_MAX-1];
  reg [SHIFT_W-1:0] shift_or_q[0:CSLOT_N-1][0:MB_MAX-1];

  // row staging
  reg [NB_MAX-1:0] stage_en_q;
  reg [NB_MAX*SHIFT_W-1:0] stage_shift_q;

  // Row weight by an adder tree
  function [WEIGHT_W-1:0] count_ones;
    input [NB_MAX-1:0] bits;
    reg [63:0] level1;
    reg [47:0] level2;
    reg [31:0] level3;
    reg [19:0] level4;
    reg [11:0] level5;
    integer n;
    begin
      for (n = 0; n < 32; n = n + 1) begin
        level1[2*n+:2] = {1'b0, bits[2*n]} + {1'b0, bits[2*n+1]};
      end
      for (n = 0; n < 16; n = n + 1) begin
        level2[3*n+:3] = {1'b0, level1[4*n+:2]} + {1'b0, level1[4*n+2+:2]};
      end
      for (n = 0; n < 8; n = n + 1) begin
        level3[4*n+:4] = {1'b0, level2[6*n+:3]} + {1'b0, level2[6*n+3+:3]};
      end
      for (n = 0; n < 4; n = n + 1) begin
        level4[5*n+:5] = {1'b0, level3[8*n+:4]} + {1'b0, level3[8*n+4+:4]};
      end
      for (n = 0; n < 2; n = n + 1) begin
        level5[6*n+:6] = {1'b0, level4[10*n+:5]} + {1'b0, level4[10*n+5+:5]};
      end
      count_ones = {1'b0, level5[5:0]} + {1'b0, level5[11:6]};
    end
  endfunction

  // Highest enabled column, halving the search at each level. Column 0 never
  // decides the result, so its bit is left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function [COL_W-1:0] top_index;
    input [NB_MAX-1:0] bits;
    reg [31:0] half32;
    reg [15:0] half16;
    reg [ 7:0] half8;
    reg [ 3:0] half4;
    begin
      top_index[5] = |bits[63:32];
      half32 = top_index[5] ? bits[63:32] : bits[31:0];
      top_index[4] = |half32[31:16];
      half16 = top_index[4] ? half32[31:16] : half32[15:0];
      top_index[3] = |half16[15:8];
      half8 = top_index[3] ? half16[15:8] : half16[7:0];
      top_index[2] = |half8[7:4];
      half4 = top_index[2] ? half8[7:4] : half8[3:0];
      top_index[1] = |half4[3:2];
      top_index[0] = top_index[1] ? half4[3] : half4[1];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // staged row summary
  wire [WEIGHT_W-1:0] stage_weight = count_ones(stage_en_q);
  wire [COL_W-1:0] stage_top_col = top_index(stage_en_q);
  wire [SHIFT_W-1:0] stage_shift_or;

  for (b = 0; b < SHIFT_W; b = b + 1) begin : g_shift_or
    wire [NB_MAX-1:0] shift_bit;

    for (r = 0; r < NB_MAX; r = r + 1) begin : g_col
      assign shift_bit[r] = stage_shift_q[r*SHIFT_W+b];
    end

    assign stage_shift_or[b] = |(shift_bit & stage_en_q);
  end

  wire stage_weight_ok = (stage_weight >= 2) && (stage_weight <= RW_MAX);

  // decode
  wire [1:0] cmd_s1 = wdata_s1[1:0];
  wire cmd_slot_s1 = wdata_s1[CMD_SLOT_BIT];
  wire [ROW_W-1:0] cmd_row_s1 = wdata_s1[CMD_ROW_LSB+:ROW_W];
  wire hit_cmd_s1 = (addr_s1 == ADDR_CMD);
  wire hit_status_s1 = (addr_s1 == ADDR_STATUS);
  wire hit_geom_s1 = (addr_s1 == ADDR_GEOM0) || (addr_s1 == ADDR_GEOM1);
  wire geom_slot_s1 = addr_s1[2];
  wire hit_row_s1 = (addr_s1[CT_AW-1:8] == ADDR_ROW[CT_AW-1:8]);
  wire [COL_W-1:0] row_col_s1 = addr_s1[2+:COL_W];

  // commit checks of the slot named by the command
  wire [ROW_W-1:0] chk_mb = mb_q[cmd_slot_s1];
  wire [NB_W-1:0] chk_nb = nb_q[cmd_slot_s1];
  wire [ZLOG_W-1:0] chk_zlog = zlog_q[cmd_slot_s1];
  wire [SHIFT_W-1:0] chk_high = ~((({{(SHIFT_W - 1) {1'b0}}, 1'b1}) << chk_zlog) - 1'b1);
  wire geom_ok_s1 = (chk_mb >= 4) && (chk_mb <= MB_MAX) && (chk_nb > {3'd0, chk_mb}) &&
      (chk_nb <= NB_MAX) && (chk_zlog >= ZLOG_MIN) && (chk_zlog <= ZLOG_TOP);
  wire [MB_MAX-1:0] row_ok_s1;

  for (r = 0; r < MB_MAX; r = r + 1) begin : g_row_check
    wire needed = (r < chk_mb);
    wire good = written_q[cmd_slot_s1][r] && weight_ok_q[cmd_slot_s1][r] &&
        ({1'b0, top_col_q[cmd_slot_s1][r]} < chk_nb) &&
        ((shift_or_q[cmd_slot_s1][r] & chk_high) == {SHIFT_W{1'b0}});
    assign row_ok_s1[r] = !needed || good;
  end

  wire commit_ok_s1 = geom_ok_s1 && (&row_ok_s1);

  // outcome, registered
  reg ack_s2;
  reg err_s2;
  reg refused_s2;
  reg [APB_DW-1:0] rdata_s2;
  reg do_open_s2;
  reg do_commit_s2;
  reg do_row_s2;
  reg do_geom_s2;
  reg do_stage_s2;
  reg slot_s2;
  reg [ROW_W-1:0] row_s2;
  reg [COL_W-1:0] col_s2;
  reg [APB_DW-1:0] wdata_s2;
  reg weight_ok_s2;
  reg [COL_W-1:0] top_col_s2;
  reg [SHIFT_W-1:0] shift_or_s2;
  reg [APB_DW-1:0] read_data;
  reg read_err;

  always @(*) begin
    read_data = {APB_DW{1'b0}};
    read_err  = 1'b0;
    if (hit_cmd_s1) begin
      read_data = {APB_DW{1'b0}};
    end else if (hit_status_s1) begin
      read_data[1:0]   = valid_q;
      read_data[3:2]   = open_q;
      read_data[15:8]  = uses_q[0];
      read_data[23:16] = uses_q[1];
    end else if (hit_geom_s1) begin
      read_data[GEOM_MB_LSB+:ROW_W] = mb_q[geom_slot_s1];
      read_data[GEOM_NB_LSB+:NB_W] = nb_q[geom_slot_s1];
      read_data[GEOM_ZLOG_LSB+:ZLOG_W] = zlog_q[geom_slot_s1];
    end else if (hit_row_s1) begin
      read_data[SHIFT_W-1:0] = stage_shift_q[row_col_s1*SHIFT_W+:SHIFT_W];
      read_data[ROW_EN_BIT]  = stage_en_q[row_col_s1];
    end else begin
      read_err = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_s2 <= 1'b0;
      err_s2 <= 1'b0;
      refused_s2 <= 1'b0;
      do_open_s2 <= 1'b0;
      do_commit_s2 <= 1'b0;
      do_row_s2 <= 1'b0;
      do_geom_s2 <= 1'b0;
      do_stage_s2 <= 1'b0;
    end else begin
      ack_s2 <= req_s1;
      err_s2 <= 1'b0;
      refused_s2 <= 1'b0;
      do_open_s2 <= 1'b0;
      do_commit_s2 <= 1'b0;
      do_row_s2 <= 1'b0;
      do_geom_s2 <= 1'b0;
      do_stage_s2 <= 1'b0;
      if (req_s1 && !write_s1) begin
        err_s2 <= read_err;
      end else if (req_s1 && hit_cmd_s1) begin
        case (cmd_s1)
          CMD_OPEN: do_open_s2 <= 1'b1;
          CMD_COMMIT: begin
            do_commit_s2 <= commit_ok_s1 && open_q[cmd_slot_s1];
            err_s2 <= !(commit_ok_s1 && open_q[cmd_slot_s1]);
            refused_s2 <= !(commit_ok_s1 && open_q[cmd_slot_s1]);
          end
          CMD_WRITE_ROW: begin
            do_row_s2 <= open_q[cmd_slot_s1] && (cmd_row_s1 < MB_MAX);
            err_s2 <= !(open_q[cmd_slot_s1] && (cmd_row_s1 < MB_MAX));
            refused_s2 <= !(open_q[cmd_slot_s1] && (cmd_row_s1 < MB_MAX));
          end
          default:  err_s2 <= 1'b1;
        endcase
      end else if (req_s1 && hit_geom_s1) begin
        do_geom_s2 <= open_q[geom_slot_s1];
        err_s2 <= !open_q[geom_slot_s1];
        refused_s2 <= !open_q[geom_slot_s1];
      end else if (req_s1 && hit_row_s1) begin
        do_stage_s2 <= 1'b1;
      end else if (req_s1) begin
        err_s2 <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    rdata_s2 <= read_data;
    slot_s2 <= hit_geom_s1 ? geom_slot_s1 : cmd_slot_s1;
    row_s2 <= cmd_row_s1;
    col_s2 <= row_col_s1;
    wdata_s2 <= wdata_s1;
    weight_ok_s2 <= stage_weight_ok;
    top_col_s2 <= stage_top_col;
    shift_or_s2 <= stage_shift_or;
  end

  // An open loses against a use taken in its own cycle, because the grant
  // that took the use has already seen the slot valid.
  wire acquire_hit_s2 = gs_ct_acquire_valid && (gs_ct_acquire_slot == slot_s2);
  wire open_ok_s2 = (uses_q[slot_s2] == {USE_W{1'b0}}) && !acquire_hit_s2;
  wire open_now = do_open_s2 && open_ok_s2;
  wire open_refused = do_open_s2 && !open_ok_s2;

  // answer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_rg_ack <= 1'b0;
      ct_rg_err <= 1'b0;
      ct_rg_refused <= 1'b0;
      ct_rg_rdata <= {APB_DW{1'b0}};
    end else begin
      ct_rg_ack <= ack_s2;
      ct_rg_err <= ack_s2 && (err_s2 || open_refused);
      ct_rg_refused <= ack_s2 && (refused_s2 || open_refused);
      ct_rg_rdata <= ack_s2 ? rdata_s2 : {APB_DW{1'b0}};
    end
  end

  // staging registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_en_q <= {NB_MAX{1'b0}};
      stage_shift_q <= {(NB_MAX * SHIFT_W) {1'b0}};
    end else if (do_stage_s2) begin
      stage_en_q[col_s2] <= wdata_s2[ROW_EN_BIT];
      stage_shift_q[col_s2*SHIFT_W+:SHIFT_W] <= wdata_s2[SHIFT_W-1:0];
    end
  end

  // slot state and use counts
  for (s = 0; s < CSLOT_N; s = s + 1) begin : g_slot
    wire mine = (slot_s2 == s);
    wire acquire = gs_ct_acquire_valid && (gs_ct_acquire_slot == s);
    wire release_use = gs_ct_release_valid && (gs_ct_release_slot == s);
    wire [NB_W-1:0] k_blocks = nb_q[s] - {3'd0, mb_q[s]};

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[s] <= 1'b0;
        open_q[s] <= 1'b0;
        uses_q[s] <= {USE_W{1'b0}};
        mb_q[s] <= {ROW_W{1'b0}};
        nb_q[s] <= {NB_W{1'b0}};
        zlog_q[s] <= {ZLOG_W{1'b0}};
        n_q[s] <= {CW_W{1'b0}};
        k_q[s] <= {CW_W{1'b0}};
        written_q[s] <= {MB_MAX{1'b0}};
        weight_ok_q[s] <= {MB_MAX{1'b0}};
      end else begin
        uses_q[s] <= uses_q[s] + {{(USE_W - 1) {1'b0}}, acquire} -
            {{(USE_W - 1) {1'b0}}, release_use};
        if (mine && open_now) begin
          valid_q[s] <= 1'b0;
          open_q[s] <= 1'b1;
          written_q[s] <= {MB_MAX{1'b0}};
        end
        if (mine && do_commit_s2) begin
          valid_q[s] <= 1'b1;
          open_q[s] <= 1'b0;
          n_q[s] <= {{(CW_W - NB_W) {1'b0}}, nb_q[s]} << zlog_q[s];
          k_q[s] <= {{(CW_W - NB_W) {1'b0}}, k_blocks} << zlog_q[s];
        end
        if (mine && do_geom_s2) begin
          mb_q[s]   <= wdata_s2[GEOM_MB_LSB+:ROW_W];
          nb_q[s]   <= wdata_s2[GEOM_NB_LSB+:NB_W];
          zlog_q[s] <= wdata_s2[GEOM_ZLOG_LSB+:ZLOG_W];
        end
        if (mine && do_row_s2) begin
          written_q[s][row_s2]   <= 1'b1;
          weight_ok_q[s][row_s2] <= weight_ok_s2;
        end
      end
    end

    for (r = 0; r < MB_MAX; r = r + 1) begin : g_row
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          top_col_q[s][r]  <= {COL_W{1'b0}};
          shift_or_q[s][r] <= {SHIFT_W{1'b0}};
        end else if (mine && do_row_s2 && row_s2 == r) begin
          top_col_q[s][r]  <= top_col_s2;
          shift_or_q[s][r] <= shift_or_s2;
        end
      end
    end

    assign ct_slot_valid[s] = valid_q[s];
    assign ct_slot_n[s*CW_W+:CW_W] = n_q[s];
    assign ct_slot_k[s*CW_W+:CW_W] = k_q[s];
    assign ct_slot_zlog[s*ZLOG_W+:ZLOG_W] = zlog_q[s];
    assign ct_slot_mb[s*ROW_W+:ROW_W] = mb_q[s];
    assign ct_slot_nb[s*NB_W+:NB_W] = nb_q[s];
  end

  // base graph rows, shifts in the low bits and enables on top
  wire [ROW_BITS-1:0] ram_rdata;

  nh_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(ROW_BITS)
  ) u_rows (
      .clk  (clk),
      .re   (dc_ct_rd_valid),
      .raddr({dc_ct_rd_slot, dc_ct_rd_row}),
      .rdata(ram_rdata),
      .we   (do_row_s2),
      .waddr({slot_s2, row_s2}),
      .wdata({stage_en_q, stage_shift_q})
  );

  assign ct_dc_row_shift = ram_rdata[NB_MAX*SHIFT_W-1:0];
  assign ct_dc_row_en = ram_rdata[ROW_BITS-1:NB_MAX*SHIFT_W];

endmodule
