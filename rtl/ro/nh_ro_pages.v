// Reorder page memory with its free map. A page is taken from the free map
// when the decoder writes it, so the reservation at admission is only a
// count. Each page in use knows its descriptor and page index, which finds
// the page for delivery and returns all pages of a descriptor in one cycle.
module nh_ro_pages #(
    parameter ZMAX = 64
) (
    clk,
    rst_n,
    dc_ro_wr_valid,
    dc_ro_wr_desc,
    dc_ro_wr_page,
    dc_ro_wr_data,
    map_rd_valid,
    map_rd_desc,
    map_rd_page,
    map_rd_phys,
    page_rd_valid,
    page_rd_phys,
    page_rd_data,
    free_valid,
    free_desc
);

  `include "nh_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire dc_ro_wr_valid;
  input wire [DESC_W-1:0] dc_ro_wr_desc;
  input wire [CWPAGE_W-1:0] dc_ro_wr_page;
  input wire [PAGE_BITS-1:0] dc_ro_wr_data;
  input wire map_rd_valid;
  input wire [DESC_W-1:0] map_rd_desc;
  input wire [CWPAGE_W-1:0] map_rd_page;
  output wire [PAGE_W-1:0] map_rd_phys;
  input wire page_rd_valid;
  input wire [PAGE_W-1:0] page_rd_phys;
  output wire [PAGE_BITS-1:0] page_rd_data;
  input wire free_valid;
  input wire [DESC_W-1:0] free_desc;

  // free map and owners
  reg [RO_PAGES-1:0] page_free_q;
  reg [PAGE_W-1:0] next_page_q;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  reg next_found_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [DESC_W-1:0] page_owner_q[0:RO_PAGES-1];

  wire [RO_PAGES-1:0] page_taken;
  wire [RO_PAGES-1:0] page_returned;
  wire [RO_PAGES-1:0] page_free_next;
  wire next_found;
  wire [PAGE_W-1:0] next_page;

  genvar p;
  generate
    for (p = 0; p < RO_PAGES; p = p + 1) begin : g_page
      assign page_taken[p] = dc_ro_wr_valid && (next_page_q == p);
      assign page_returned[p] = free_valid && !page_free_q[p] && (page_owner_q[p] == free_desc);
    end
  endgenerate

  assign page_free_next = (page_free_q & ~page_taken) | page_returned;

  nh_ro_ffs #(
      .WIDTH  (RO_PAGES),
      .INDEX_W(PAGE_W)
  ) u_next_page (
      .bits (page_free_next),
      .found(next_found),
      .index(next_page)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_free_q  <= {RO_PAGES{1'b1}};
      next_page_q  <= {PAGE_W{1'b0}};
      next_found_q <= 1'b0;
    end else begin
      page_free_q  <= page_free_next;
      next_page_q  <= next_page;
      next_found_q <= next_found;
    end
  end

  always @(posedge clk) begin
    if (dc_ro_wr_valid) page_owner_q[next_page_q] <= dc_ro_wr_desc;
  end

  // page lookup
  // Every page in use records its descriptor and page index, so the page that
  // holds page u of a descriptor is found by matching all of them at once.
  reg [CWPAGE_W-1:0] page_index_q[0:RO_PAGES-1];
  reg [PAGE_W-1:0] map_phys_q;
  wire [RO_PAGES-1:0] page_match;
  wire [PAGE_W-1:0] match_phys;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire match_found;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (p = 0; p < RO_PAGES; p = p + 1) begin : g_match
      assign page_match[p] = !page_free_q[p] && (page_owner_q[p] == map_rd_desc) &&
                             (page_index_q[p] == map_rd_page);
    end
  endgenerate

  nh_ro_ffs #(
      .WIDTH  (RO_PAGES),
      .INDEX_W(PAGE_W)
  ) u_match (
      .bits (page_match),
      .found(match_found),
      .index(match_phys)
  );

  always @(posedge clk) begin
    if (dc_ro_wr_valid) page_index_q[next_page_q] <= dc_ro_wr_page;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_phys_q <= {PAGE_W{1'b0}};
    end else if (map_rd_valid) begin
      map_phys_q <= match_phys;
    end
  end

  assign map_rd_phys = map_phys_q;

  // page memory
  nh_ram_1r1w #(
      .DEPTH(RO_PAGES),
      .WIDTH(PAGE_BITS),
      .AW   (PAGE_W)
  ) u_page_ram (
      .clk  (clk),
      .re   (page_rd_valid),
      .raddr(page_rd_phys),
      .rdata(page_rd_data),
      .we   (dc_ro_wr_valid),
      .waddr(next_page_q),
      .wdata(dc_ro_wr_data)
  );

endmodule
