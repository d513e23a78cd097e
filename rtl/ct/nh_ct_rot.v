// Cyclic rotator of the decoder's column slices.
// Posteriors of a lifting size Z below ZMAX are kept Z-periodic across the
// column, so rotating all ZMAX entries by an amount under Z rotates every
// replica alike and no stage needs to know Z. Level k takes two bits of the
// amount and moves the entries by 0 to 3 times 4^k, and entry i takes entry
// (i + amount) mod ZMAX.
module nh_ct_rot #(
    parameter ZMAX  = 64,
    parameter WIDTH = 7
) (
    input  wire [           7:0] amount,
    input  wire [ZMAX*WIDTH-1:0] data_in,
    output wire [ZMAX*WIDTH-1:0] data_out
);

  `include "nh_defs.vh"

  localparam LEVELS = (ZLOG_MAX + 1) / 2;
  localparam DATA_W = ZMAX * WIDTH;

  genvar k;
  genvar i;

  if (ZLOG_MAX < SHIFT_W) begin : g_unused
    wire unused_amount = |amount[SHIFT_W-1:ZLOG_MAX];
  end

  // radix-4 shifter
  // An odd ZLOG_MAX leaves the last level one bit of the amount.
  wire [DATA_W-1:0] level_data[0:LEVELS];

  assign level_data[0] = data_in;

  for (k = 0; k < LEVELS; k = k + 1) begin : g_level
    localparam STEP = 1 << (2 * k);

    wire [1:0] digit;
    wire [3:0] pick = 4'b0001 << digit;

    if (2 * k + 1 < ZLOG_MAX) begin : g_two
      assign digit = amount[2*k+:2];
    end else begin : g_one
      assign digit = {1'b0, amount[2*k]};
    end

    for (i = 0; i < ZMAX; i = i + 1) begin : g_entry
      wire [WIDTH-1:0] by0 = level_data[k][i*WIDTH+:WIDTH];
      wire [WIDTH-1:0] by1 = level_data[k][((i+STEP)%ZMAX)*WIDTH+:WIDTH];
      wire [WIDTH-1:0] by2 = level_data[k][((i+2*STEP)%ZMAX)*WIDTH+:WIDTH];
      wire [WIDTH-1:0] by3 = level_data[k][((i+3*STEP)%ZMAX)*WIDTH+:WIDTH];

      assign level_data[k+1][i*WIDTH+:WIDTH] = ({WIDTH{pick[0]}} & by0) | ({WIDTH{pick[1]}} & by1) |
          ({WIDTH{pick[2]}} & by2) | ({WIDTH{pick[3]}} & by3);
    end
  end

  assign data_out = level_data[LEVELS];

endmodule
