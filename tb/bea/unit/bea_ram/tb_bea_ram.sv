// Unit test of bea_ram (band-energy alarm specification, section 10.7): two instances (8 rows
// of 8 x 36 and of 16 x 32 bits) against an array model: writes with random column masks at
// the edge, the row read port and the word read port combinational, never-written words not
// compared.
`timescale 1ns / 1ps
module tb_bea_ram;
  `include "bea_unit.svh"
  logic [  2:0] wr_row_a;
  logic [  7:0] wr_mask_a;
  logic [287:0] wr_data_a;
  logic [  2:0] rd_row_a;
  logic [287:0] rd_data_a;
  logic [  2:0] rd2_row_a;
  logic [  2:0] rd2_col_a;
  logic [ 35:0] rd2_data_a;
  logic [  2:0] wr_row_b;
  logic [ 15:0] wr_mask_b;
  logic [511:0] wr_data_b;
  logic [  2:0] rd_row_b;
  logic [511:0] rd_data_b;
  logic [  2:0] rd2_row_b;
  logic [  3:0] rd2_col_b;
  logic [ 31:0] rd2_data_b;

  bea_ram #(
      .ROWS  (8),
      .ROW_AW(3),
      .COLS  (8),
      .COL_AW(3),
      .WIDTH (36)
  ) u_ram_a (
      .clk         (clk),
      .ram_wr_row  (wr_row_a),
      .ram_wr_mask (wr_mask_a),
      .ram_wr_data (wr_data_a),
      .ram_rd_row  (rd_row_a),
      .ram_rd_data (rd_data_a),
      .ram_rd2_row (rd2_row_a),
      .ram_rd2_col (rd2_col_a),
      .ram_rd2_data(rd2_data_a)
  );

  bea_ram #(
      .ROWS  (8),
      .ROW_AW(3),
      .COLS  (16),
      .COL_AW(4),
      .WIDTH (32)
  ) u_ram_b (
      .clk         (clk),
      .ram_wr_row  (wr_row_b),
      .ram_wr_mask (wr_mask_b),
      .ram_wr_data (wr_data_b),
      .ram_rd_row  (rd_row_b),
      .ram_rd_data (rd_data_b),
      .ram_rd2_row (rd2_row_b),
      .ram_rd2_col (rd2_col_b),
      .ram_rd2_data(rd2_data_b)
  );

  logic [35:0] model_a[0:7][0:7];
  logic known_a[0:7][0:7];
  logic [31:0] model_b[0:7][0:15];
  logic known_b[0:7][0:15];

  function automatic logic [35:0] rnd36();
    rnd36 = {rnd(), rnd()};
  endfunction

  initial begin
    integer i;
    integer r;
    integer c;
    for (r = 0; r < 8; r = r + 1) begin
      for (c = 0; c < 16; c = c + 1) begin
        if (c < 8) known_a[r][c] = 1'b0;
        known_b[r][c] = 1'b0;
      end
    end
    wr_mask_a = 8'd0;
    wr_mask_b = 16'd0;
    rst_n = 1'b1;
    for (i = 0; i < 3000; i = i + 1) begin
      @(negedge clk);
      wr_row_a  = rnd();
      wr_mask_a = (rnd() % 3 == 0) ? 8'd0 : rnd();
      for (c = 0; c < 8; c = c + 1) wr_data_a[36*c+:36] = rnd36();
      wr_row_b  = rnd();
      wr_mask_b = (rnd() % 3 == 0) ? 16'd0 : rnd();
      for (c = 0; c < 16; c = c + 1) wr_data_b[32*c+:32] = rnd();
      rd_row_a  = rnd();
      rd2_row_a = rnd();
      rd2_col_a = rnd();
      rd_row_b  = rnd();
      rd2_row_b = rnd();
      rd2_col_b = rnd();
      #1;
      // combinational reads of what was written before this cycle's edge
      for (c = 0; c < 8; c = c + 1)
      if (known_a[rd_row_a][c])
        check(rd_data_a[36*c+:36] == model_a[rd_row_a][c], $sformatf(
              "A row %0d col %0d", rd_row_a, c));
      if (known_a[rd2_row_a][rd2_col_a])
        check(rd2_data_a == model_a[rd2_row_a][rd2_col_a], "A word port");
      for (c = 0; c < 16; c = c + 1)
      if (known_b[rd_row_b][c])
        check(rd_data_b[32*c+:32] == model_b[rd_row_b][c], $sformatf(
              "B row %0d col %0d", rd_row_b, c));
      if (known_b[rd2_row_b][rd2_col_b])
        check(rd2_data_b == model_b[rd2_row_b][rd2_col_b], "B word port");
      @(posedge clk);
      for (c = 0; c < 8; c = c + 1)
      if (wr_mask_a[c]) begin
        model_a[wr_row_a][c] = wr_data_a[36*c+:36];
        known_a[wr_row_a][c] = 1'b1;
      end
      for (c = 0; c < 16; c = c + 1)
      if (wr_mask_b[c]) begin
        model_b[wr_row_b][c] = wr_data_b[32*c+:32];
        known_b[wr_row_b][c] = 1'b1;
      end
    end
    pass("bea_ram");
  end
endmodule
