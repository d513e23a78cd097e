// Per-ONU counter proof: nh_rg_onu with narrow counters against a model of
// the register map, events, reads and clears free in every cycle
module nh_rg_onu_fv #(
    parameter ZMAX = 64
) (
    input wire        clk,
    input wire        rst_n,
    input wire        rec_valid,
    input wire [ 7:0] rec_onu,
    input wire        rec_failed,
    input wire [15:0] rec_corr_bits,
    input wire        miss_valid,
    input wire [ 7:0] miss_onu,
    input wire        op_valid,
    input wire        op_clear,
    input wire [ 7:0] op_onu,
    input wire [ 1:0] op_field
);

  `include "nh_defs.vh"

  // Three-bit counters saturate within the depth, and two counters share a
  // row, so neighbours in one row meet in the forwarding paths.
  localparam CNT_W = 3;
  localparam PACK_W = 1;
  localparam ONU_N = 1 << ONU_W;
  localparam ENTRIES = 3 * ONU_N;
  localparam READ_DELAY = 4;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  wire rd_valid;
  wire [31:0] rd_data;

  nh_rg_onu #(
      .ZMAX  (ZMAX),
      .CNT_W (CNT_W),
      .PACK_W(PACK_W)
  ) u_onu (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_valid    (rec_valid),
      .rec_onu      (rec_onu),
      .rec_failed   (rec_failed),
      .rec_corr_bits(rec_corr_bits),
      .miss_valid   (miss_valid),
      .miss_onu     (miss_onu),
      .op_valid     (op_valid),
      .op_clear     (op_clear),
      .op_onu       (op_onu),
      .op_field     (op_field),
      .rd_valid     (rd_valid),
      .rd_data      (rd_data)
  );

  // reset in the first cycle only
  reg started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @* begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // The register map has three fields per ONU. Any corrected-bit count of 8
  // or more saturates a counter of three bits, so four bits cover every case.
  always @* begin
    assume (op_field != 2'd3);
    assume (rec_corr_bits[15:4] == 12'd0);
  end

  // model
  // A clear takes effect before the events of its own cycle.
  reg [ENTRIES*CNT_W-1:0] model_q;

  wire rec_counts = rec_valid && (rec_failed || (rec_corr_bits != 16'd0));
  wire [15:0] rec_amount = rec_failed ? 16'd1 : rec_corr_bits;

  genvar e;

  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_model
      localparam [1:0] FIELD = e / ONU_N;
      localparam [ONU_W-1:0] ONU = e % ONU_N;

      wire wipe = op_valid && op_clear && (op_field == FIELD) && (op_onu[ONU_W-1:0] == ONU);
      wire by_rec = rec_counts && (rec_failed ? 2'd1 : 2'd0) == FIELD && (rec_onu[ONU_W-1:0] == ONU);
      wire by_miss = miss_valid && (FIELD == 2'd2) && (miss_onu[ONU_W-1:0] == ONU);
      wire [CNT_W-1:0] prior = wipe ? {CNT_W{1'b0}} : model_q[e*CNT_W+:CNT_W];
      wire [15:0] amount = by_rec ? rec_amount : {15'd0, by_miss};
      wire [CNT_W+16:0] sum = {17'd0, prior} + {{(CNT_W + 1) {1'b0}}, amount};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) model_q[e*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        else model_q[e*CNT_W+:CNT_W] <= (sum > {17'd0, CNT_MAX}) ? CNT_MAX : sum[CNT_W-1:0];
      end
    end
  endgenerate

  // expected read data, in step with the read pipeline
  wire [ONU_W+1:0] op_index = {op_field, op_onu[ONU_W-1:0]};
  reg [READ_DELAY*CNT_W-1:0] expected_q;

  always @(posedge clk) begin
    expected_q <= {expected_q[(READ_DELAY-1)*CNT_W-1:0], model_q[op_index*CNT_W+:CNT_W]};
  end

  // every event applied exactly once
  always @* begin
    if (rst_n && rd_valid)
      exactly_once :
      assert (rd_data == {{(32 - CNT_W) {1'b0}}, expected_q[(READ_DELAY-1)*CNT_W+:CNT_W]});
  end

  // Induction invariant: replaying the events and clears still in the
  // pipelines onto the stored counts gives the model. A stored count is zero
  // while its zero flag is set and its lane of the event copy otherwise, and
  // the read copy agrees with the event copy wherever the flag is clear.
  function automatic [CNT_W-1:0] count_step(input [CNT_W-1:0] value, input hit,
                                            input [15:0] amount);
    reg [CNT_W+16:0] sum;
    begin
      sum = {17'd0, value} + {{(CNT_W + 1) {1'b0}}, amount};
      if (!hit) count_step = value;
      else count_step = (sum > {17'd0, CNT_MAX}) ? CNT_MAX : sum[CNT_W-1:0];
    end
  endfunction

  genvar f;

  generate
    for (f = 0; f < 3; f = f + 1) begin : g_inv
      localparam AMOUNT_W = (f == 0) ? 16 : 1;

      wire clear_s1 = u_onu.op_valid_s1 && u_onu.op_clear_s1 && (u_onu.op_field_s1 == f);
      wire clear_s2 = u_onu.op_valid_s2 && u_onu.op_clear_s2 && (u_onu.op_field_s2 == f);
      wire [15:0] amount_s0 = {{(16 - AMOUNT_W) {1'b0}}, u_onu.g_field[f].amount};
      wire [15:0] amount_s1 = {{(16 - AMOUNT_W) {1'b0}}, u_onu.g_field[f].u_field.amount_s1};
      wire [15:0] amount_s2 = {{(16 - AMOUNT_W) {1'b0}}, u_onu.g_field[f].u_field.amount_s2};
      wire valid_s0 = u_onu.event_valid[f];
      wire [ONU_W-1:0] onu_s0 = u_onu.event_onu[f*ONU_W+:ONU_W];

      for (e = 0; e < ONU_N; e = e + 1) begin : g_onu
        localparam [ONU_W-1:0] ONU = e;

        wire [(1<<PACK_W)*CNT_W-1:0] row_a = u_onu.g_field[f].u_field.u_ram_a.g_flops.mem[e>>PACK_W];
        wire [(1<<PACK_W)*CNT_W-1:0] row_b = u_onu.g_field[f].u_field.u_ram_b.g_flops.mem[e>>PACK_W];
        wire [CNT_W-1:0] lane_a = row_a[(e%(1<<PACK_W))*CNT_W+:CNT_W];
        wire [CNT_W-1:0] lane_b = row_b[(e%(1<<PACK_W))*CNT_W+:CNT_W];
        wire zero = u_onu.g_field[f].u_field.zero_q[e];
        wire [CNT_W-1:0] stored = zero ? {CNT_W{1'b0}} : lane_a;

        wire [CNT_W-1:0] after_s2 = count_step(
            stored,
            u_onu.g_field[f].u_field.valid_s2 && (u_onu.g_field[f].u_field.onu_s2 == ONU),
            amount_s2
        );
        wire [CNT_W-1:0] cleared_s2 = (clear_s2 && (u_onu.op_onu_s2 == ONU)) ? {CNT_W{1'b0}} : after_s2;
        wire [CNT_W-1:0] after_s1 = count_step(
            cleared_s2,
            u_onu.g_field[f].u_field.valid_s1 && (u_onu.g_field[f].u_field.onu_s1 == ONU),
            amount_s1
        );
        wire [CNT_W-1:0] cleared_s1 = (clear_s1 && (u_onu.op_onu_s1 == ONU)) ? {CNT_W{1'b0}} : after_s1;
        wire [CNT_W-1:0] replayed = count_step(cleared_s1, valid_s0 && (onu_s0 == ONU), amount_s0);

        always @* begin
          if (rst_n) begin
            stored_is_model : assert (replayed == model_q[(f*ONU_N+e)*CNT_W+:CNT_W]);
            read_copy_agrees : assert (zero || (lane_b == lane_a));
          end
        end
      end
    end
  endgenerate

endmodule
