// One-port RAM

`include "plc_assert.svh"

module plc_ram_1p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Macro choice
  // Each tiling is charged the macros' footprint with the 2 um placement halo, which
  // favours a few wide macros over many narrow ones and keeps the address fanout low.
  localparam int unsigned CHOICES = 5;
  localparam int unsigned CHOICE_DEPTH[CHOICES] = '{256, 64, 2048, 128, 256};
  localparam int unsigned CHOICE_WIDTH[CHOICES] = '{256, 256, 39, 64, 32};
  localparam longint unsigned CHOICE_X_NM[CHOICES] = '{33250, 33250, 20330, 16720, 8360};
  localparam longint unsigned CHOICE_Y_NM[CHOICES] = '{84000, 46800, 166600, 21600, 42000};
  localparam longint unsigned HALO_NM = 2000;

  function automatic int unsigned pick();
    longint unsigned best_area;
    int unsigned best_tiles;
    int unsigned best;
    best = 0;
    best_area = '1;
    best_tiles = '1;
    for (int i = 0; i < CHOICES; i++) begin
      int unsigned tiles;
      longint unsigned area;
      tiles = ((WIDTH + CHOICE_WIDTH[i] - 1) / CHOICE_WIDTH[i]) *
          ((DEPTH + CHOICE_DEPTH[i] - 1) / CHOICE_DEPTH[i]);
      area = longint'(tiles) * (CHOICE_X_NM[i] + 2 * HALO_NM) * (CHOICE_Y_NM[i] + 2 * HALO_NM);
      if (area < best_area || (area == best_area && tiles < best_tiles)) begin
        best = i;
        best_area = area;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

  localparam int unsigned SEL = pick();

`ifdef SYNTHESIS
  localparam bit USE_MACRO = (WIDTH * DEPTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) mem[addr_i] <= wdata_i;
        rdata_o <= mem[addr_i];
      end
    end
  end else begin : g_macro
    localparam int unsigned MACRO_DEPTH = CHOICE_DEPTH[SEL];
    localparam int unsigned MACRO_WIDTH = CHOICE_WIDTH[SEL];
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*MACRO_WIDTH-1:0] wide_wdata;
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row_sel, row_sel_q;

    // Split address into row and word
    assign wide_wdata = (COLS * MACRO_WIDTH)'(wdata_i);
    assign macro_addr = MACRO_ADDR_W'(addr_i);
    if (ROWS > 1) begin : g_rows
      assign row_sel = ROW_W'(addr_i >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    // Remember the row being read
    always_ff @(posedge clk_i) begin
      if (en_i) row_sel_q <= row_sel;
    end

    assign rdata_o = WIDTH'(row_rdata[row_sel_q]);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;
      assign row_en = en_i && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_WIDTH-1:0] col_wdata;
        logic [MACRO_WIDTH-1:0] col_rdata;
        assign col_wdata = wide_wdata[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = col_rdata;

        if (SEL == 0) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end else if (SEL == 1) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end else if (SEL == 2) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end else if (SEL == 3) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end
      end
    end
  end

  // Check address range
  `PLC_ASSERT(a_addr_range, en_i |-> 32'(addr_i) < DEPTH)

endmodule
