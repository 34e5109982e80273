// Band-energy alarm storage wrapper (band-energy alarm specification, sections 6 and 10.7):
// ROWS x COLS words of WIDTH bits in flops with decoded word selects, as a register file: one
// write port, one column-wise row read port and one word read port, both AND-OR.
module bea_ram #(
    parameter integer ROWS  = 8,
    parameter integer COLS  = 8,
    parameter integer WIDTH = 36
) (
    input  wire                  clk,
    input  wire [ ROWS*COLS-1:0] ram_wr_sel,
    input  wire [COLS*WIDTH-1:0] ram_wr_data,
    input  wire [ ROWS*COLS-1:0] ram_rd_sel,
    output wire [COLS*WIDTH-1:0] ram_rd_data,
    input  wire [ ROWS*COLS-1:0] ram_rd2_sel,
    output wire [     WIDTH-1:0] ram_rd2_data
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "bea_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // Data only: a word is never used before it is written (the specification, section 6), so
  // the flops need no reset. Word (r, c) is at (r*COLS + c)*WIDTH.
  reg [ROWS*COLS*WIDTH-1:0] ram_words_q;

  // The selects arrive decoded from flops, so that no address decode with a fanout of a whole
  // row sits in front of the array: each select line drives WIDTH gates.
  integer wr_word;
  always @(posedge clk) begin
    for (wr_word = 0; wr_word < ROWS * COLS; wr_word = wr_word + 1) begin
      if (ram_wr_sel[wr_word]) begin
        ram_words_q[wr_word*WIDTH+:WIDTH] <= ram_wr_data[(wr_word%COLS)*WIDTH+:WIDTH];
      end
    end
  end

  reg     [COLS*WIDTH-1:0] ram_rd_or;
  reg     [     WIDTH-1:0] ram_rd2_or;
  integer                  rd_word;
  always @(*) begin
    ram_rd_or  = {COLS * WIDTH{1'b0}};
    ram_rd2_or = {WIDTH{1'b0}};
    for (rd_word = 0; rd_word < ROWS * COLS; rd_word = rd_word + 1) begin
      ram_rd_or[(rd_word%COLS)*WIDTH+:WIDTH] = ram_rd_or[(rd_word%COLS)*WIDTH+:WIDTH]
          | ({WIDTH{ram_rd_sel[rd_word]}} & ram_words_q[rd_word*WIDTH+:WIDTH]);
      ram_rd2_or = ram_rd2_or | ({WIDTH{ram_rd2_sel[rd_word]}} & ram_words_q[rd_word*WIDTH+:WIDTH]);
    end
  end

  assign ram_rd_data  = ram_rd_or;
  assign ram_rd2_data = ram_rd2_or;

endmodule
