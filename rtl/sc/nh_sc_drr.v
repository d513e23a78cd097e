// Deficit round robin over the ONUs that hold a decoder slot past the floor.
// Each such ONU has an entry with its deficit in iterations. A request wins
// when its ONU has deficit left, or when no other pending ONU has any, in
// which case every pending ONU is refilled by the quantum first. The first
// request of an ONU without an entry also starts a new round, so it wins and
// no ONU already in the round is left behind it. An entry is dropped as soon
// as its ONU has no pending slot.
module nh_sc_drr #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    rg_sc_quantum,
    slot_pending,
    slot_onus,
    req_valid,
    req_onu,
    req_win,
    req_grant
);

  `include "nh_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [ITER_W-1:0] rg_sc_quantum;
  input wire [DEC_SLOTS-1:0] slot_pending;
  input wire [DEC_SLOTS*ONU_W-1:0] slot_onus;
  input wire req_valid;
  input wire [ONU_W-1:0] req_onu;
  output wire req_win;
  input wire req_grant;

  reg [DEC_SLOTS-1:0] entry_valid_q;
  reg [ONU_W-1:0] entry_onu_q[0:DEC_SLOTS-1];
  reg [ITER_W-1:0] entry_deficit_q[0:DEC_SLOTS-1];

  // entries still backed by a pending slot, and the requester's entry
  wire [DEC_SLOTS-1:0] entry_live;
  wire [DEC_SLOTS-1:0] entry_hit;
  wire [DEC_SLOTS-1:0] entry_credit;

  genvar e;
  genvar s;
  generate
    for (e = 0; e < DEC_SLOTS; e = e + 1) begin : g_entry
      wire [DEC_SLOTS-1:0] backed;

      for (s = 0; s < DEC_SLOTS; s = s + 1) begin : g_slot
        assign backed[s] = slot_pending[s] && (slot_onus[s*ONU_W+:ONU_W] == entry_onu_q[e]);
      end

      assign entry_live[e] = entry_valid_q[e] && (|backed);
      assign entry_hit[e] = entry_live[e] && (entry_onu_q[e] == req_onu);
      assign entry_credit[e] = entry_live[e] && (entry_deficit_q[e] != 0);
    end
  endgenerate

  wire hit = |entry_hit;
  wire own_credit = |(entry_hit & entry_credit);
  wire other_credit = |(~entry_hit & entry_credit);
  wire new_round = !own_credit && !other_credit;
  wire refill = new_round || !hit;

  assign req_win = req_valid && (own_credit || refill);

  // a new ONU takes the lowest entry without a pending slot
  reg free_found;
  reg [DSLOT_W-1:0] free_entry;
  integer f;

  always @(*) begin
    free_found = 1'b0;
    free_entry = {DSLOT_W{1'b0}};
    for (f = DEC_SLOTS - 1; f >= 0; f = f - 1) begin
      if (!entry_live[f]) begin
        free_found = 1'b1;
        free_entry = f[DSLOT_W-1:0];
      end
    end
  end

  wire alloc = req_valid && req_grant && !hit && free_found;
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= {DEC_SLOTS{1'b0}};
      for (k = 0; k < DEC_SLOTS; k = k + 1) begin
        entry_onu_q[k] <= {ONU_W{1'b0}};
        entry_deficit_q[k] <= {ITER_W{1'b0}};
      end
    end else begin
      entry_valid_q <= entry_live;

      if (req_valid && req_grant) begin
        for (k = 0; k < DEC_SLOTS; k = k + 1) begin
          if (entry_hit[k]) begin
            entry_deficit_q[k] <= (new_round ? rg_sc_quantum : entry_deficit_q[k]) - 1'b1;
          end else if (entry_live[k] && refill) begin
            entry_deficit_q[k] <= rg_sc_quantum;
          end
        end

        if (alloc) begin
          entry_valid_q[free_entry] <= 1'b1;
          entry_onu_q[free_entry] <= req_onu;
          entry_deficit_q[free_entry] <= rg_sc_quantum - 1'b1;
        end
      end
    end
  end

endmodule
