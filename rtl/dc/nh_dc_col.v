// Decoder column slice: posterior storage of one block column for the four
// slots, kept rotated by the shift of the last row that touched the column.
// A lifting size below ZMAX is stored Z-periodic, one replica per Z entries, so
// the rotator is a plain ZMAX-entry rotation and the replicas stay equal.
// Stage 1 rotates the slot's posteriors by the difference to the new row's
// shift and subtracts the old check message, stage 4 adds the new message and
// writes the posteriors back. Load and unload reach the storage directly.
module nh_dc_col #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    p1_valid,
    p1_slot,
    p1_en,
    p1_shift,
    s1_slot,
    s1_old_sign,
    s1_old_mag,
    s2_mag,
    s2_sgnq,
    s2_sgnp,
    s4_slot,
    s4_write,
    s4_rot,
    s4_zmask,
    s4_prod,
    s4_new_mag,
    s4_sgnq,
    s5_flip,
    ld_we,
    ld_slot,
    ld_llr,
    ul_slot,
    ul_hard,
    ul_chan
);

  `include "nh_defs.vh"

  input wire clk;
  input wire rst_n;

  // pre-stage p1, rotation amount of the row that issues next
  input wire p1_valid;
  input wire [DSLOT_W-1:0] p1_slot;
  input wire p1_en;
  input wire [SHIFT_W-1:0] p1_shift;

  // stage 1 read, subtract of the old message
  input wire [DSLOT_W-1:0] s1_slot;
  input wire [ZMAX-1:0] s1_old_sign;
  input wire [ZMAX*MAG_W-1:0] s1_old_mag;
  output reg [ZMAX*MIN_W-1:0] s2_mag;
  output reg [ZMAX-1:0] s2_sgnq;
  output reg [ZMAX-1:0] s2_sgnp;

  // stage 4 add of the new message, write back
  input wire [DSLOT_W-1:0] s4_slot;
  input wire s4_write;
  input wire s4_rot;
  input wire [ZMAX-1:0] s4_zmask;
  input wire [ZMAX-1:0] s4_prod;
  input wire [ZMAX*MAG_W-1:0] s4_new_mag;
  output wire [ZMAX-1:0] s4_sgnq;
  output reg s5_flip;

  // load and unload
  input wire ld_we;
  input wire [DSLOT_W-1:0] ld_slot;
  input wire [ZMAX*LLR_W-1:0] ld_llr;
  input wire [DSLOT_W-1:0] ul_slot;
  output wire [ZMAX-1:0] ul_hard;
  output wire [ZMAX-1:0] ul_chan;

  localparam [MIN_W-1:0] MAG_SAT = P_MAX;
  localparam signed [P_W:0] SAT_HIGH = P_MAX;
  localparam signed [P_W:0] SAT_LOW = -P_MAX;

  integer k;
  genvar z;

  // posteriors, channel decisions and current rotation per slot
  reg [ZMAX*P_W-1:0] post_q[0:DEC_SLOTS-1];
  reg [ZMAX-1:0] chan_q[0:DEC_SLOTS-1];
  reg [SHIFT_W-1:0] rot_q[0:DEC_SLOTS-1];

  // row enable and shift of this column per stage
  reg en_s1;
  reg en_s2;
  reg en_s3;
  reg en_s4;
  reg [SHIFT_W-1:0] shift_s1;
  reg [SHIFT_W-1:0] shift_s2;
  reg [SHIFT_W-1:0] shift_s3;
  reg [SHIFT_W-1:0] shift_s4;
  reg [SHIFT_W-1:0] amount_s1;

  // rotation amount
  // The previous row of the same slot is in stage 4 and writes its rotation
  // at the end of this cycle, so its shift is taken from the pipeline. The
  // difference needs no wrap to Z, because Z divides ZMAX and the storage is
  // Z-periodic.
  wire s4_moves = s4_write && en_s4;
  wire [SHIFT_W-1:0] rot_now = s4_moves ? shift_s4 : rot_q[p1_slot];
  wire [SHIFT_W-1:0] amount_p1 = p1_shift - rot_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_s1 <= 1'b0;
      en_s2 <= 1'b0;
      en_s3 <= 1'b0;
      en_s4 <= 1'b0;
    end else begin
      en_s1 <= p1_valid && p1_en;
      en_s2 <= en_s1;
      en_s3 <= en_s2;
      en_s4 <= en_s3;
    end
  end

  always @(posedge clk) begin
    amount_s1 <= amount_p1;
    shift_s1  <= p1_shift;
    shift_s2  <= shift_s1;
    shift_s3  <= shift_s2;
    shift_s4  <= shift_s3;
  end

  // stage 1 read and rotate
  wire [DEC_SLOTS-1:0] s1_pick = {{(DEC_SLOTS - 1) {1'b0}}, 1'b1} << s1_slot;
  reg [ZMAX*P_W-1:0] post_rd;
  wire [ZMAX*P_W-1:0] post_rot;
  integer rd;

  always @(*) begin
    post_rd = {(ZMAX * P_W) {1'b0}};
    for (rd = 0; rd < DEC_SLOTS; rd = rd + 1) begin
      post_rd = post_rd | ({(ZMAX * P_W) {s1_pick[rd]}} & post_q[rd]);
    end
  end

  nh_ct_rot #(
      .ZMAX (ZMAX),
      .WIDTH(P_W)
  ) u_rot (
      .amount  (amount_s1),
      .data_in (post_rd),
      .data_out(post_rot)
  );

  // stage 1 subtract, magnitude and sign
  // A disabled column shows magnitude 63 and positive signs, so it drops out of
  // the sign product and parity. It can win the minimum only on a tie at 63, and
  // then both minima are 63 and the messages come out the same.
  wire [ZMAX*MIN_W-1:0] mag_s1;
  wire [ZMAX-1:0] sgnq_s1;
  wire [ZMAX-1:0] sgnp_s1;

  for (z = 0; z < ZMAX; z = z + 1) begin : g_sub
    wire [P_W-1:0] post = post_rot[z*P_W+:P_W];
    wire add_old = s1_old_sign[z];
    wire [P_W:0] old_term = {(P_W + 1) {!add_old}} ^ {{(P_W + 1 - MAG_W) {1'b0}}, s1_old_mag[z*MAG_W+:MAG_W]};
    wire signed [P_W:0] diff = {post[P_W-1], post} + old_term + {{P_W{1'b0}}, !add_old};
    wire over = diff > SAT_HIGH;
    wire under = diff < SAT_LOW;
    wire [MIN_W-1:0] low = diff[MIN_W-1:0];
    wire [MIN_W-1:0] mag = (over || under) ? MAG_SAT : diff[P_W] ? -low : low;

    assign mag_s1[z*MIN_W+:MIN_W] = en_s1 ? mag : MAG_SAT;
    assign sgnq_s1[z] = en_s1 && diff[P_W];
    assign sgnp_s1[z] = en_s1 && post[P_W-1];
  end

  // stages 2 to 4 carry the subtracted value and the sign as read
  reg [ZMAX*MIN_W-1:0] mag_s3;
  reg [ZMAX*MIN_W-1:0] mag_s4;
  reg [ZMAX-1:0] sgnq_s3;
  reg [ZMAX-1:0] sgnq_s4;
  reg [ZMAX-1:0] sgnp_s3;
  reg [ZMAX-1:0] sgnp_s4;

  always @(posedge clk) begin
    s2_mag  <= mag_s1;
    s2_sgnq <= sgnq_s1;
    s2_sgnp <= sgnp_s1;
    mag_s3  <= s2_mag;
    sgnq_s3 <= s2_sgnq;
    sgnp_s3 <= s2_sgnp;
    mag_s4  <= mag_s3;
    sgnq_s4 <= sgnq_s3;
    sgnp_s4 <= sgnp_s3;
  end

  assign s4_sgnq = sgnq_s4;

  // stage 4 add of the new message
  // The new message has the sign of Q unless the sign product is set, so one
  // adder forms |Q| + m (saturated) or |Q| - m, and the sign of Q is applied
  // last. A rotate-back row adds nothing.
  wire [ZMAX*P_W-1:0] post_wr;
  wire [ZMAX-1:0] flip_s4;

  for (z = 0; z < ZMAX; z = z + 1) begin : g_add
    wire [MIN_W:0] mag = {1'b0, mag_s4[z*MIN_W+:MIN_W]};
    wire [MIN_W:0] msg = s4_rot ? {(MIN_W + 1) {1'b0}} :
        {{(MIN_W + 1 - MAG_W) {1'b0}}, s4_new_mag[z*MAG_W+:MAG_W]};
    wire opposite = s4_prod[z] && !s4_rot;
    wire [MIN_W:0] total = mag + (opposite ? -msg : msg);
    wire [P_W-1:0] size = opposite ? total : total[MIN_W] ? {1'b0, MAG_SAT} : total;
    wire [P_W-1:0] post = sgnq_s4[z] ? -size : size;
    wire out_neg = opposite ? post[P_W-1] : sgnq_s4[z];

    assign post_wr[z*P_W+:P_W] = post;
    assign flip_s4[z] = s4_zmask[z] && (out_neg != sgnp_s4[z]);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_flip <= 1'b0;
    end else begin
      s5_flip <= s4_moves && !s4_rot && (|flip_s4);
    end
  end

  // load data, sign extended
  wire [ZMAX*P_W-1:0] post_ld;
  wire [ZMAX-1:0] chan_ld;

  for (z = 0; z < ZMAX; z = z + 1) begin : g_load
    wire [LLR_W-1:0] llr = ld_llr[z*LLR_W+:LLR_W];

    assign post_ld[z*P_W+:P_W] = {{(P_W - LLR_W) {llr[LLR_W-1]}}, llr};
    assign chan_ld[z] = llr[LLR_W-1];
  end

  // storage write
  // A load wins over stage 4 on the same slot, although the two never meet
  // there.
  wire [DEC_SLOTS-1:0] ld_pick = {{(DEC_SLOTS - 1) {1'b0}}, ld_we} << ld_slot;
  wire [DEC_SLOTS-1:0] s4_pick = {{(DEC_SLOTS - 1) {1'b0}}, s4_moves} << s4_slot;
  wire [DEC_SLOTS-1:0] wr_pick = s4_pick & ~ld_pick;
  wire [DEC_SLOTS-1:0] hold_pick = ~(s4_pick | ld_pick);
  integer wr;

  always @(posedge clk) begin
    for (wr = 0; wr < DEC_SLOTS; wr = wr + 1) begin
      post_q[wr] <= ({(ZMAX * P_W) {ld_pick[wr]}} & post_ld) | ({(ZMAX * P_W) {wr_pick[wr]}} & post_wr) |
          ({(ZMAX * P_W) {hold_pick[wr]}} & post_q[wr]);
      chan_q[wr] <= ({ZMAX{ld_pick[wr]}} & chan_ld) | ({ZMAX{!ld_pick[wr]}} & chan_q[wr]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < DEC_SLOTS; k = k + 1) rot_q[k] <= {SHIFT_W{1'b0}};
    end else begin
      if (s4_moves) rot_q[s4_slot] <= shift_s4;
      if (ld_we) rot_q[ld_slot] <= {SHIFT_W{1'b0}};
    end
  end

  // unload read of the hard decisions and channel decisions
  wire [DEC_SLOTS-1:0] ul_pick = {{(DEC_SLOTS - 1) {1'b0}}, 1'b1} << ul_slot;
  reg [ZMAX*P_W-1:0] post_ul;
  reg [ZMAX-1:0] chan_ul;
  integer ul;

  always @(*) begin
    post_ul = {(ZMAX * P_W) {1'b0}};
    chan_ul = {ZMAX{1'b0}};
    for (ul = 0; ul < DEC_SLOTS; ul = ul + 1) begin
      post_ul = post_ul | ({(ZMAX * P_W) {ul_pick[ul]}} & post_q[ul]);
      chan_ul = chan_ul | ({ZMAX{ul_pick[ul]}} & chan_q[ul]);
    end
  end

  for (z = 0; z < ZMAX; z = z + 1) begin : g_unload
    assign ul_hard[z] = post_ul[z*P_W+P_W-1];
  end

  assign ul_chan = chan_ul;

endmodule
