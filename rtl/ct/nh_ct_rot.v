// Cyclic rotator of the decoder's column slices.
// Every aligned block of Z = 2^zlog entries is rotated on its own, so entry i
// of a block takes entry (i + amount) mod Z. Stage k moves the entries by 2^k
// when amount bit k is set. The entries that wrap to the bottom of a block
// depend on Z, so each stage takes its wrapped source from a decode of zlog.
module nh_ct_rot #(
    parameter ZMAX  = 64,
    parameter WIDTH = 7
) (
    input  wire [           3:0] zlog,
    input  wire [           7:0] amount,
    input  wire [ZMAX*WIDTH-1:0] data_in,
    output wire [ZMAX*WIDTH-1:0] data_out
);

  `include "nh_defs.vh"

  localparam STAGES = ZLOG_MAX;
  localparam ZSIZES = ZLOG_MAX - ZLOG_MIN + 1;

  genvar s, k, i;

  // block size decode
  wire [ZSIZES-1:0] zlog_hot;

  for (s = 0; s < ZSIZES; s = s + 1) begin : g_zdec
    assign zlog_hot[s] = (zlog == ZLOG_MIN + s);
  end

  if (STAGES < SHIFT_W) begin : g_unused
    wire unused_amount = |amount[SHIFT_W-1:STAGES];
  end

  // log shifter
  wire [ZMAX*WIDTH-1:0] stage_data[0:STAGES];

  assign stage_data[0] = data_in;

  for (k = 0; k < STAGES; k = k + 1) begin : g_stage
    localparam STEP = 1 << k;

    for (i = 0; i < ZMAX; i = i + 1) begin : g_entry
      localparam PLAIN = (i + STEP) % ZMAX;

      wire [ZSIZES-1:0] wrap;
      wire [WIDTH-1:0] wrap_acc[0:ZSIZES];
      wire [WIDTH-1:0] plain_data;
      wire [WIDTH-1:0] keep_data;

      assign wrap_acc[0] = {WIDTH{1'b0}};

      for (s = 0; s < ZSIZES; s = s + 1) begin : g_size
        localparam BLOCK = 1 << (ZLOG_MIN + s);
        localparam WRAPS = (STEP < BLOCK) && ((i % BLOCK) >= BLOCK - STEP);
        localparam SOURCE = WRAPS ? (i + STEP - BLOCK) : i;

        assign wrap[s] = WRAPS ? zlog_hot[s] : 1'b0;
        assign wrap_acc[s+1] = wrap_acc[s] |
            ({WIDTH{wrap[s]}} & stage_data[k][SOURCE*WIDTH+:WIDTH]);
      end

      assign plain_data = stage_data[k][PLAIN*WIDTH+:WIDTH];
      assign keep_data = stage_data[k][i*WIDTH+:WIDTH];

      assign stage_data[k+1][i*WIDTH+:WIDTH] =
          !amount[k] ? keep_data : (|wrap) ? wrap_acc[ZSIZES] : plain_data;
    end
  end

  assign data_out = stage_data[STAGES];

endmodule
