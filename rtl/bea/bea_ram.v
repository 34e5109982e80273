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

  assign ram_rd_data  = ram_words_q[ram_rd_row*RAM_ROW_BITS+:RAM_ROW_BITS];
  assign ram_rd2_data = ram_words_q[ram_rd2_row*RAM_ROW_BITS+ram_rd2_col*WIDTH+:WIDTH];

endmodule
