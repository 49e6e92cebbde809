// Two-port RAM, one read and one write

`include "plc_assert.svh"

module plc_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // Macro choice
  // Each tiling is charged the macros' footprint with the 2 um placement halo, which
  // favours a few large register files over many small ones.
  localparam int unsigned CHOICES = 4;
  localparam int unsigned CHOICE_DEPTH[CHOICES] = '{128, 64, 32, 2048};
  localparam int unsigned CHOICE_WIDTH[CHOICES] = '{64, 64, 46, 39};
  localparam longint unsigned CHOICE_X_NM[CHOICES] = '{8360, 8360, 6080, 20330};
  localparam longint unsigned CHOICE_Y_NM[CHOICES] = '{33600, 28000, 16800, 166600};
  localparam longint unsigned HALO_NM = 2000;
  localparam int unsigned MAX_REGFILE_TILES = 64;

  function automatic int unsigned pick();
    longint unsigned best_area;
    int unsigned best_tiles;
    int unsigned best;
    best = 3;
    best_area = '1;
    best_tiles = '1;
    for (int i = 0; i < 3; i++) begin
      int unsigned tiles;
      longint unsigned area;
      tiles = ((WIDTH + CHOICE_WIDTH[i] - 1) / CHOICE_WIDTH[i]) *
          ((DEPTH + CHOICE_DEPTH[i] - 1) / CHOICE_DEPTH[i]);
      area = longint'(tiles) * (CHOICE_X_NM[i] + 2 * HALO_NM) * (CHOICE_Y_NM[i] + 2 * HALO_NM);
      if (tiles <= MAX_REGFILE_TILES &&
          (area < best_area || (area == best_area && tiles < best_tiles))) begin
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
      if (wr_en_i) mem[wr_addr_i] <= wr_data_i;
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) rd_data_o <= mem[rd_addr_i];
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
    logic [MACRO_ADDR_W-1:0] macro_waddr, macro_raddr;
    logic [ROW_W-1:0] wr_row, rd_row, rd_row_q;

    // Split addresses into row and word
    assign wide_wdata  = (COLS * MACRO_WIDTH)'(wr_data_i);
    assign macro_waddr = MACRO_ADDR_W'(wr_addr_i);
    assign macro_raddr = MACRO_ADDR_W'(rd_addr_i);
    if (ROWS > 1) begin : g_rows
      assign wr_row = ROW_W'(wr_addr_i >> MACRO_ADDR_W);
      assign rd_row = ROW_W'(rd_addr_i >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    // Remember the row being read
    always_ff @(posedge clk_i) begin
      if (rd_en_i) rd_row_q <= rd_row;
    end

    assign rd_data_o = WIDTH'(row_rdata[rd_row_q]);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wen;
      logic row_ren;
      assign row_wen = wr_en_i && (wr_row == ROW_W'(row));
      assign row_ren = rd_en_i && (rd_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_WIDTH-1:0] col_wdata;
        logic [MACRO_WIDTH-1:0] col_rdata;
        assign col_wdata = wide_wdata[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = col_rdata;

        if (SEL == 0) begin : g_rf_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_wen),
              .waddr_in (macro_waddr),
              .wdata_in (col_wdata),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (row_ren),
              .raddr_in (macro_raddr),
              .rdata_out(col_rdata)
          );
        end else if (SEL == 1) begin : g_rf_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_wen),
              .waddr_in (macro_waddr),
              .wdata_in (col_wdata),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (row_ren),
              .raddr_in (macro_raddr),
              .rdata_out(col_rdata)
          );
        end else if (SEL == 2) begin : g_rf_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_wen),
              .waddr_in (macro_waddr),
              .wdata_in (col_wdata),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (row_ren),
              .raddr_in (macro_raddr),
              .rdata_out(col_rdata)
          );
        end else begin : g_ram_2048x39
          // The one-port macro can't read and write in one cycle. The write takes the
          // port and the read in that cycle returns the written word's old data, so a
          // RAM this large must never be read and written together.
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_wen || row_ren),
              .we_in  (row_wen),
              .addr_in(row_wen ? macro_waddr : macro_raddr),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end
      end
    end
  end

  // Check address ranges
  `PLC_ASSERT(a_wr_addr_range, wr_en_i |-> 32'(wr_addr_i) < DEPTH)
  `PLC_ASSERT(a_rd_addr_range, rd_en_i |-> 32'(rd_addr_i) < DEPTH)

endmodule
