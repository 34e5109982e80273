// Unit test of bea_ram (band-energy alarm specification, section 10.7): two instances (8 rows
// of 8 x 36 and of 16 x 32 bits), register files with decoded selects, against an array model:
// writes of any select pattern at the edge, the row port (one select per column at most, OR
// over the rows) and the word port (one select at most) combinational; a read of a word never
// written is not compared.
`timescale 1ns / 1ps
module tb_bea_ram;
  `include "bea_unit.svh"
  logic [ 63:0] wr_sel_a;
  logic [287:0] wr_data_a;
  logic [ 63:0] rd_sel_a;
  logic [287:0] rd_data_a;
  logic [ 63:0] rd2_sel_a;
  logic [ 35:0] rd2_data_a;
  logic [127:0] wr_sel_b;
  logic [511:0] wr_data_b;
  logic [127:0] rd_sel_b;
  logic [511:0] rd_data_b;
  logic [127:0] rd2_sel_b;
  logic [ 31:0] rd2_data_b;

  bea_ram #(
      .ROWS (8),
      .COLS (8),
      .WIDTH(36)
  ) u_ram_a (
      .clk         (clk),
      .ram_wr_sel  (wr_sel_a),
      .ram_wr_data (wr_data_a),
      .ram_rd_sel  (rd_sel_a),
      .ram_rd_data (rd_data_a),
      .ram_rd2_sel (rd2_sel_a),
      .ram_rd2_data(rd2_data_a)
  );

  bea_ram #(
      .ROWS (8),
      .COLS (16),
      .WIDTH(32)
  ) u_ram_b (
      .clk         (clk),
      .ram_wr_sel  (wr_sel_b),
      .ram_wr_data (wr_data_b),
      .ram_rd_sel  (rd_sel_b),
      .ram_rd_data (rd_data_b),
      .ram_rd2_sel (rd2_sel_b),
      .ram_rd2_data(rd2_data_b)
  );

  logic [35:0] model_a[0:7][0:7];
  logic known_a[0:7][0:7];
  logic [31:0] model_b[0:7][0:15];
  logic known_b[0:7][0:15];
  integer compared;

  function automatic logic [35:0] rnd36();
    rnd36 = {rnd(), rnd()};
  endfunction

  initial begin
    integer i;
    integer r;
    integer c;
    integer row_a[ 0:7];
    integer row_b[0:15];
    integer w_r;
    integer w_c;
    logic   ok;
    compared = 0;
    for (r = 0; r < 8; r = r + 1) begin
      for (c = 0; c < 16; c = c + 1) begin
        if (c < 8) known_a[r][c] = 1'b0;
        known_b[r][c] = 1'b0;
      end
    end
    wr_sel_a = '0;
    wr_sel_b = '0;
    rst_n = 1'b1;
    for (i = 0; i < 4000; i = i + 1) begin
      @(negedge clk);
      // writes: a whole row, one word, or any pattern
      case (rnd() % 4)
        0: wr_sel_a = '0;
        1: wr_sel_a = 64'hFF << (8 * (rnd() % 8));
        2: wr_sel_a = 64'd1 << (rnd() % 64);
        default: wr_sel_a = {rnd(), rnd()};
      endcase
      case (rnd() % 4)
        0: wr_sel_b = '0;
        1: wr_sel_b = 128'hFFFF << (16 * (rnd() % 8));
        2: wr_sel_b = 128'd1 << (rnd() % 128);
        default: wr_sel_b = {rnd(), rnd(), rnd(), rnd()};
      endcase
      for (c = 0; c < 8; c = c + 1) wr_data_a[36*c+:36] = rnd36();
      for (c = 0; c < 16; c = c + 1) wr_data_b[32*c+:32] = rnd();
      // row port: at most one row per column
      rd_sel_a = '0;
      for (c = 0; c < 8; c = c + 1) begin
        row_a[c] = (rnd() % 5 == 0) ? -1 : (rnd() % 3 == 0 ? rnd() % 8 : (i % 8));
        if (row_a[c] >= 0) rd_sel_a[8*row_a[c]+c] = 1'b1;
      end
      rd_sel_b = '0;
      for (c = 0; c < 16; c = c + 1) begin
        row_b[c] = (rnd() % 5 == 0) ? -1 : (rnd() % 3 == 0 ? rnd() % 8 : (i % 8));
        if (row_b[c] >= 0) rd_sel_b[16*row_b[c]+c] = 1'b1;
      end
      // word port: one select or none
      w_r = rnd() % 8;
      w_c = rnd() % 16;
      rd2_sel_a = (rnd() % 6 == 0) ? '0 : 64'd1 << (8 * w_r + w_c % 8);
      rd2_sel_b = (rnd() % 6 == 0) ? '0 : 128'd1 << (16 * w_r + w_c);
      #1;
      for (c = 0; c < 8; c = c + 1) begin
        if (row_a[c] < 0) check(rd_data_a[36*c+:36] == 36'd0, "A column without a select not 0");
        else if (known_a[row_a[c]][c]) begin
          check(rd_data_a[36*c+:36] == model_a[row_a[c]][c], $sformatf(
                "A row %0d col %0d", row_a[c], c));
          compared = compared + 1;
        end
      end
      for (c = 0; c < 16; c = c + 1) begin
        if (row_b[c] < 0) check(rd_data_b[32*c+:32] == 32'd0, "B column without a select not 0");
        else if (known_b[row_b[c]][c]) begin
          check(rd_data_b[32*c+:32] == model_b[row_b[c]][c], $sformatf(
                "B row %0d col %0d", row_b[c], c));
          compared = compared + 1;
        end
      end
      if (rd2_sel_a == 0) check(rd2_data_a == 36'd0, "A word port without a select not 0");
      else if (known_a[w_r][w_c%8]) check(rd2_data_a == model_a[w_r][w_c%8], "A word port");
      if (rd2_sel_b == 0) check(rd2_data_b == 32'd0, "B word port without a select not 0");
      else if (known_b[w_r][w_c]) check(rd2_data_b == model_b[w_r][w_c], "B word port");
      @(posedge clk);
      for (r = 0; r < 8; r = r + 1) begin
        for (c = 0; c < 8; c = c + 1)
        if (wr_sel_a[8*r+c]) begin
          model_a[r][c] = wr_data_a[36*c+:36];
          known_a[r][c] = 1'b1;
        end
        for (c = 0; c < 16; c = c + 1)
        if (wr_sel_b[16*r+c]) begin
          model_b[r][c] = wr_data_b[32*c+:32];
          known_b[r][c] = 1'b1;
        end
      end
    end
    check(compared > 20000, "too few words compared");
    pass("bea_ram");
  end
endmodule
