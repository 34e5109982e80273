// Band-energy alarm storage wrapper (band-energy alarm specification, sections 6 and 10.7):
// ROWS x COLS words of WIDTH bits in flops, one masked row write at the clock edge, one
// combinational row read and one combinational word read.
module bea_ram #(
    parameter integer ROWS   = 8,
    parameter integer ROW_AW = 3,
    parameter integer COLS   = 8,
    parameter integer COL_AW = 3,
    parameter integer WIDTH  = 36
) (
    input  wire                  clk,
    input  wire [    ROW_AW-1:0] ram_wr_row,
    input  wire [      COLS-1:0] ram_wr_mask,
    input  wire [COLS*WIDTH-1:0] ram_wr_data,
    input  wire [    ROW_AW-1:0] ram_rd_row,
    output wire [COLS*WIDTH-1:0] ram_rd_data,
    input  wire [    ROW_AW-1:0] ram_rd2_row,
    input  wire [    COL_AW-1:0] ram_rd2_col,
    output wire [     WIDTH-1:0] ram_rd2_data
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "bea_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer RAM_ROW_BITS = COLS * WIDTH;

  // Data only: a word is never used before it is written (the specification, section 6), so
  // the flops need no reset.
  reg [ROWS*RAM_ROW_BITS-1:0] ram_words_q;

  integer row;
  integer col;
  always @(posedge clk) begin
    for (row = 0; row < ROWS; row = row + 1) begin
      for (col = 0; col < COLS; col = col + 1) begin
        if (ram_wr_mask[col] && (ram_wr_row == row[ROW_AW-1:0])) begin
          ram_words_q[row*RAM_ROW_BITS+col*WIDTH+:WIDTH] <= ram_wr_data[col*WIDTH+:WIDTH];
        end
      end
    end
  end

  // Reads are AND-OR selects of whole rows and words: a row of 8 x 36 bits is no power of two,
  // so an indexed part-select would build a full shifter over the array.
  reg     [RAM_ROW_BITS-1:0] ram_rd_sel;
  reg     [RAM_ROW_BITS-1:0] ram_rd2_row_sel;
  reg     [       WIDTH-1:0] ram_rd2_sel;
  integer                    sel_row;
  integer                    sel_col;
  always @(*) begin
    ram_rd_sel = {RAM_ROW_BITS{1'b0}};
    ram_rd2_row_sel = {RAM_ROW_BITS{1'b0}};
    for (sel_row = 0; sel_row < ROWS; sel_row = sel_row + 1) begin
      ram_rd_sel = ram_rd_sel | ({RAM_ROW_BITS{ram_rd_row == sel_row[ROW_AW-1:0]}}
          & ram_words_q[sel_row*RAM_ROW_BITS+:RAM_ROW_BITS]);
      ram_rd2_row_sel = ram_rd2_row_sel | ({RAM_ROW_BITS{ram_rd2_row == sel_row[ROW_AW-1:0]}}
          & ram_words_q[sel_row*RAM_ROW_BITS+:RAM_ROW_BITS]);
    end
    ram_rd2_sel = {WIDTH{1'b0}};
    for (sel_col = 0; sel_col < COLS; sel_col = sel_col + 1) begin
      ram_rd2_sel = ram_rd2_sel | ({WIDTH{ram_rd2_col == sel_col[COL_AW-1:0]}}
          & ram_rd2_row_sel[sel_col*WIDTH+:WIDTH]);
    end
  end

  assign ram_rd_data  = ram_rd_sel;
  assign ram_rd2_data = ram_rd2_sel;

endmodule
