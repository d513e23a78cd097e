// Code table proof: nh_ct, its bound checker and the promises of its neighbours
module nh_ct_fv #(
    parameter ZMAX = 16
) (
    input wire clk,
    input wire rst_n,
    input wire rg_ct_req,
    input wire rg_ct_write,
    input wire [11:0] rg_ct_addr,
    input wire [31:0] rg_ct_wdata,
    input wire gs_ct_acquire_valid,
    input wire gs_ct_acquire_slot,
    input wire gs_ct_release_valid,
    input wire gs_ct_release_slot,
    input wire dc_ct_rd_valid,
    input wire dc_ct_rd_slot,
    input wire [3:0] dc_ct_rd_row
);

  wire ct_rg_ack;
  wire [31:0] ct_rg_rdata;
  wire ct_rg_err;
  wire ct_rg_refused;
  wire [1:0] ct_slot_valid;
  wire [31:0] ct_slot_n;
  wire [31:0] ct_slot_k;
  wire [7:0] ct_slot_zlog;
  wire [7:0] ct_slot_mb;
  wire [13:0] ct_slot_nb;
  wire [63:0] ct_dc_row_en;
  wire [511:0] ct_dc_row_shift;

  nh_ct #(
      .ZMAX(ZMAX)
  ) u_ct (
      .clk                (clk),
      .rst_n              (rst_n),
      .rg_ct_req          (rg_ct_req),
      .rg_ct_write        (rg_ct_write),
      .rg_ct_addr         (rg_ct_addr),
      .rg_ct_wdata        (rg_ct_wdata),
      .ct_rg_ack          (ct_rg_ack),
      .ct_rg_rdata        (ct_rg_rdata),
      .ct_rg_err          (ct_rg_err),
      .ct_rg_refused      (ct_rg_refused),
      .gs_ct_acquire_valid(gs_ct_acquire_valid),
      .gs_ct_acquire_slot (gs_ct_acquire_slot),
      .gs_ct_release_valid(gs_ct_release_valid),
      .gs_ct_release_slot (gs_ct_release_slot),
      .ct_slot_valid      (ct_slot_valid),
      .ct_slot_n          (ct_slot_n),
      .ct_slot_k          (ct_slot_k),
      .ct_slot_zlog       (ct_slot_zlog),
      .ct_slot_mb         (ct_slot_mb),
      .ct_slot_nb         (ct_slot_nb),
      .dc_ct_rd_valid     (dc_ct_rd_valid),
      .dc_ct_rd_slot      (dc_ct_rd_slot),
      .dc_ct_rd_row       (dc_ct_rd_row),
      .ct_dc_row_en       (ct_dc_row_en),
      .ct_dc_row_shift    (ct_dc_row_shift)
  );

  // reset in the first cycle only
  reg started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @* begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // The register unit waits for each answer before the next request, and the
  // grant sequencer takes a use of a valid slot only, holds at most one per
  // burst table entry and gives back only a use it holds. The checker asserts
  // these in simulation.
  wire [8:0] uses0 = u_ct.u_ct_sva.g_slot[0].uses_q;
  wire [8:0] uses1 = u_ct.u_ct_sva.g_slot[1].uses_q;

  always @* begin
    if (rg_ct_req) assume (u_ct.u_ct_sva.pending_q == 2'd0);
    if (gs_ct_acquire_valid) assume (ct_slot_valid[gs_ct_acquire_slot]);
    if (gs_ct_acquire_valid) assume ({1'b0, uses0} + {1'b0, uses1} < 10'd128);
    if (gs_ct_release_valid && !(gs_ct_acquire_valid && (gs_ct_acquire_slot == gs_ct_release_slot)))
      assume (gs_ct_release_slot ? (uses1 != 0) : (uses0 != 0));
  end

  // reachable cases, so that the assumptions above leave room for traffic
  always @(posedge clk) begin
    if (rst_n) begin
      cover (ct_slot_valid[0] && (uses0 != 0));
      cover (ct_rg_ack && ct_rg_refused);
      cover (u_ct.do_row_s2);
    end
  end

endmodule
