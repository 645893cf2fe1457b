// Single-port RAM with a synchronous read and a bit write mask. Arrays over
// 4,096 bits are tiled from IHP SG13G2 1P SRAM macros when GB_SRAM_MACROS is
// defined, and simulation always uses the flop model below.
module gb_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_cs,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    input  wire [ WIDTH-1:0] ram_wmask,
    output wire [ WIDTH-1:0] ram_rdata
);

  localparam BITS = DEPTH * WIDTH;
  localparam MACRO_MIN_BITS = 4096;

`ifdef GB_SRAM_MACROS
  localparam MACROS_ON = 1;
`else
  localparam MACROS_ON = 0;
`endif
  localparam USE_MACRO = (MACROS_ON == 1 && BITS > MACRO_MIN_BITS) ? 1 : 0;

  // macro shape
  localparam MACRO_W = (WIDTH > 32) ? 64 : (WIDTH > 16) ? 32 : (WIDTH > 8) ? 16 : 8;
  localparam MACRO_D =
      (MACRO_W == 64) ? ((DEPTH >= 2048) ? 2048 : (DEPTH >= 1024) ? 1024 : (DEPTH >= 512) ? 512 :
                         (DEPTH > 64) ? 256 : 64) :
      (MACRO_W == 32) ? ((DEPTH >= 1024) ? 1024 : (DEPTH >= 512) ? 512 : 256) :
      ((DEPTH >= 4096) ? 4096 : (DEPTH >= 1024) ? 1024 : (DEPTH >= 512) ? 512 : 256);
  localparam MACRO_A = (MACRO_D == 4096) ? 12 : (MACRO_D == 2048) ? 11 :
                       (MACRO_D == 1024) ? 10 : (MACRO_D == 512) ? 9 : (MACRO_D == 64) ? 6 : 8;
  localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam ROW_W = (ROWS > 1) ? ((ADDR_W > MACRO_A) ? ADDR_W - MACRO_A : 1) : 1;
  localparam PAD_W = COLS * MACRO_W;

  generate
    if (USE_MACRO == 0) begin : g_flops

      reg [WIDTH-1:0] ram_array[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_q;

      always @(posedge clk) begin
        if (ram_cs) begin
          if (ram_we) begin
            ram_array[ram_addr] <= (ram_array[ram_addr] & ~ram_wmask) | (ram_wdata & ram_wmask);
          end else begin
            ram_rdata_q <= ram_array[ram_addr];
          end
        end
      end

      assign ram_rdata = ram_rdata_q;

    end else begin : g_macros

      wire    [  PAD_W-1:0] pad_wdata;
      wire    [  PAD_W-1:0] pad_wmask;
      wire    [MACRO_A-1:0] macro_addr;
      wire    [  ROW_W-1:0] row_sel;
      reg     [  ROW_W-1:0] row_sel_q;
      wire    [  PAD_W-1:0] row_rdata  [0:ROWS-1];
      reg     [  PAD_W-1:0] mux_rdata;
      wire    [   ROWS-1:0] row_hit_q;
      integer               row_index;

      // address split and padding
      if (PAD_W > WIDTH) begin : g_pad
        assign pad_wdata = {{(PAD_W - WIDTH) {1'b0}}, ram_wdata};
        assign pad_wmask = {{(PAD_W - WIDTH) {1'b0}}, ram_wmask};
      end else begin : g_nopad
        assign pad_wdata = ram_wdata;
        assign pad_wmask = ram_wmask;
      end

      if (ADDR_W >= MACRO_A) begin : g_addr_cut
        assign macro_addr = ram_addr[MACRO_A-1:0];
      end else begin : g_addr_ext
        assign macro_addr = {{(MACRO_A - ADDR_W) {1'b0}}, ram_addr};
      end

      if (ROWS > 1) begin : g_rows
        assign row_sel = ram_addr[ADDR_W-1:MACRO_A];
      end else begin : g_one_row
        assign row_sel = 1'b0;
      end

      // output row follows the last read
      always @(posedge clk) begin
        if (ram_cs && !ram_we) begin
          row_sel_q <= row_sel;
        end
      end

      always @(*) begin
        mux_rdata = {PAD_W{1'b0}};
        for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin
          mux_rdata = mux_rdata | (row_rdata[row_index] & {PAD_W{row_hit_q[row_index]}});
        end
      end

      assign ram_rdata = mux_rdata[WIDTH-1:0];

      genvar row, col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire               macro_men = ram_cs && (row_sel == row);
          wire               macro_wen = ram_we;
          wire               macro_ren = !ram_we;
          wire [MACRO_W-1:0] macro_din = pad_wdata[col*MACRO_W+:MACRO_W];
          wire [MACRO_W-1:0] macro_bm = pad_wmask[col*MACRO_W+:MACRO_W];
          wire [MACRO_W-1:0] macro_dout;

          assign row_rdata[row][col*MACRO_W+:MACRO_W] = macro_dout;

          if (col == 0) begin : g_hit
            localparam [ROW_W-1:0] ROW_CODE = row;
            assign row_hit_q[row] = (row_sel_q == ROW_CODE);
          end

          if (MACRO_W == 64 && MACRO_D == 2048) begin : g_2048x64
            RM_IHPSG13_1P_2048x64_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (macro_men),
                .A_WEN      (macro_wen),
                .A_REN      (macro_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (macro_din),
                .A_DLY      (1'b1),
                .A_DOUT     (macro_dout),
                .A_BM       (macro_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_A{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else if (MACRO_W == 64 && MACRO_D == 1024) begin : g_1024x64
            RM_IHPSG13_1P_1024x64_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (macro_men),
                .A_WEN      (macro_wen),
                .A_REN      (macro_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (macro_din),
                .A_DLY      (1'b1),
                .A_DOUT     (macro_dout),
                .A_BM       (macro_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_A{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else if (MACRO_W == 64 && MACRO_D == 512) begin : g_512x64
            RM_IHPSG13_1P_512x64_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (macro_men),
                .A_WEN      (macro_wen),
                .A_REN      (macro_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (macro_din),
                .A_DLY      (1'b1),
                .A_DOUT     (macro_dout),
                .A_BM       (macro_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_A{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else if (MACRO_W == 64 && MACRO_D == 64) begin : g_64x64
            RM_IHPSG13_1P_64x64_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (macro_men),
                .A_WEN      (macro_wen),
                .A_REN      (macro_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (macro_din),
                .A_DLY      (1'b1),
                .A_DOUT     (macro_dout),
                .A_BM       (macro_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_A{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else if (MACRO_W == 64) begin : g_256x64
            RM_IHPSG13_1P_256x64_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (macro_men),
                .A_WEN      (macro_wen),
                .A_REN      (macro_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (macro_din),
                .A_DLY      (1'b1),
                .A_DOUT     (macro_dout),
                .A_BM       (macro_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_A{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else if (MACRO_W == 32 && MACRO_D == 1024) begin : g_1024x32
            RM_IHPSG13_1P_1024x32_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (macro_men),
                .A_WEN      (macro_wen),
                .A_REN      (macro_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (macro_din),
                .A_DLY      (1'b1),
                .A_DOUT     (macro_dout),
                .A_BM       (macro_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_A{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else if (MACRO_W == 32 && MACRO_D == 512) begin : g_512x32
            RM_IHPSG13_1P_512x32_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (macro_men),
                .A_WEN      (macro_wen),
                .A_REN      (macro_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (macro_din),
                .A_DLY      (1'b1),
                .A_DOUT     (macro_dout),
                .A_BM       (macro_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_A{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else if (MACRO_W == 32) begin : g_256x32
            RM_IHPSG13_1P_256x32_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (macro_men),
                .A_WEN      (macro_wen),
                .A_REN      (macro_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (macro_din),
                .A_DLY      (1'b1),
                .A_DOUT     (macro_dout),
                .A_BM       (macro_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_A{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else if (MACRO_W == 16 && MACRO_D == 4096) begin : g_4096x16
            RM_IHPSG13_1P_4096x16_c3_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (macro_men),
                .A_WEN      (macro_wen),
                .A_REN      (macro_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (macro_din),
                .A_DLY      (1'b1),
                .A_DOUT     (macro_dout),
                .A_BM       (macro_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_A{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else if (MACRO_W == 16 && MACRO_D == 1024) begin : g_1024x16
            RM_IHPSG13_1P_1024x16_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (macro_men),
                .A_WEN      (macro_wen),
                .A_REN      (macro_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (macro_din),
                .A_DLY      (1'b1),
                .A_DOUT     (macro_dout),
                .A_BM       (macro_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_A{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else if (MACRO_W == 16 && MACRO_D == 512) begin : g_512x16
            RM_IHPSG13_1P_512x16_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (macro_men),
                .A_WEN      (macro_wen),
                .A_REN      (macro_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (macro_din),
                .A_DLY      (1'b1),
                .A_DOUT     (macro_dout),
                .A_BM       (macro_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_A{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else if (MACRO_W == 16) begin : g_256x16
            RM_IHPSG13_1P_256x16_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (macro_men),
                .A_WEN      (macro_wen),
                .A_REN      (macro_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (macro_din),
                .A_DLY      (1'b1),
                .A_DOUT     (macro_dout),
                .A_BM       (macro_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_A{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else if (MACRO_D == 4096) begin : g_4096x8
            RM_IHPSG13_1P_4096x8_c3_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (macro_men),
                .A_WEN      (macro_wen),
                .A_REN      (macro_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (macro_din),
                .A_DLY      (1'b1),
                .A_DOUT     (macro_dout),
                .A_BM       (macro_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_A{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else if (MACRO_D == 1024) begin : g_1024x8
            RM_IHPSG13_1P_1024x8_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (macro_men),
                .A_WEN      (macro_wen),
                .A_REN      (macro_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (macro_din),
                .A_DLY      (1'b1),
                .A_DOUT     (macro_dout),
                .A_BM       (macro_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_A{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else if (MACRO_D == 512) begin : g_512x8
            RM_IHPSG13_1P_512x8_c3_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (macro_men),
                .A_WEN      (macro_wen),
                .A_REN      (macro_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (macro_din),
                .A_DLY      (1'b1),
                .A_DOUT     (macro_dout),
                .A_BM       (macro_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_A{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else begin : g_256x8
            RM_IHPSG13_1P_256x8_c3_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (macro_men),
                .A_WEN      (macro_wen),
                .A_REN      (macro_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (macro_din),
                .A_DLY      (1'b1),
                .A_DOUT     (macro_dout),
                .A_BM       (macro_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_A{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end
        end
      end

    end
  endgenerate

endmodule
