// Cyclic rotator of the decoder's column slices.
// Posteriors of a lifting size Z below ZMAX are kept Z-periodic across the
// column, so rotating all ZMAX entries by an amount under Z rotates every
// replica alike and no stage needs to know Z. Stage k moves the entries by 2^k
// when amount bit k is set, and entry i takes entry (i + amount) mod ZMAX.
module nh_ct_rot #(
    parameter ZMAX  = 64,
    parameter WIDTH = 7
) (
    input  wire [           7:0] amount,
    input  wire [ZMAX*WIDTH-1:0] data_in,
    output wire [ZMAX*WIDTH-1:0] data_out
);

  `include "nh_defs.vh"

  localparam STAGES = ZLOG_MAX;
  localparam DATA_W = ZMAX * WIDTH;

  genvar k;

  if (STAGES < SHIFT_W) begin : g_unused
    wire unused_amount = |amount[SHIFT_W-1:STAGES];
  end

  // log shifter
  wire [DATA_W-1:0] stage_data[0:STAGES];

  assign stage_data[0] = data_in;

  for (k = 0; k < STAGES; k = k + 1) begin : g_stage
    localparam STEP_W = (1 << k) * WIDTH;

    wire [DATA_W-1:0] rotated = {stage_data[k][STEP_W-1:0], stage_data[k][DATA_W-1:STEP_W]};

    assign stage_data[k+1] = amount[k] ? rotated : stage_data[k];
  end

  assign data_out = stage_data[STAGES];

endmodule
