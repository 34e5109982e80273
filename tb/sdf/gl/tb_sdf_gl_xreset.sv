// Reset from unknown state on the gate-level netlist of sdf_top (Icarus, no initial values):
// rst_n low for a few cycles, then released with every input idle. Every cycle from the second
// reset cycle on, each output bit must be 0 or 1 and hold its reset value (all 0, PREADY 1);
// then APB reads of ID, STATUS and FIFO_STAT must return their reset values.
`timescale 1ns / 1ps
module tb_sdf_gl_xreset;
  localparam integer RESET_CYCLES = 6;
  localparam integer RUN_CYCLES = 48;
  localparam integer WATCHDOG_CYCLES = 1000;
  // reset values of the specification's register map
  localparam [11:0] A_ID = 12'h000;
  localparam [11:0] A_FIFO_STAT = 12'h010;
  localparam [11:0] A_STATUS = 12'h020;
  localparam [31:0] ID_VALUE = 32'h5344_4602;  // specification 9.2, release 1.1

  reg            clk;
  reg            rst_n;
  reg            psel;
  reg            penable;
  reg     [11:0] paddr;
  integer        cycle;
  integer        checks;
  integer        errors;

  wire           sdf_mclk_out;
  wire    [31:0] prdata;
  wire           pready;
  wire           pslverr;
  wire           sdf_out_valid;
  wire    [15:0] sdf_out_data;
  wire    [ 2:0] sdf_out_chan;
  wire    [ 2:0] sdf_out_flags;
  wire           sdf_irq;

  // Inputs are known and idle: no modulator activity, no APB transfer, the sink ready.
  sdf_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .sdf_mdat     (8'd0),
      .sdf_mclk_in  (8'd0),
      .sdf_mclk_out (sdf_mclk_out),
      .sdf_sync_in  (1'b0),
      .PSEL         (psel),
      .PENABLE      (penable),
      .PWRITE       (1'b0),
      .PADDR        (paddr),
      .PWDATA       (32'd0),
      .PSTRB        (4'd0),
      .PPROT        (3'd0),
      .PRDATA       (prdata),
      .PREADY       (pready),
      .PSLVERR      (pslverr),
      .sdf_out_valid(sdf_out_valid),
      .sdf_out_ready(1'b1),
      .sdf_out_data (sdf_out_data),
      .sdf_out_chan (sdf_out_chan),
      .sdf_out_flags(sdf_out_flags),
      .sdf_irq      (sdf_irq)
  );

  initial begin
    clk = 1'b0;
    forever #6.25 clk = ~clk;
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_sdf_gl_xreset: watchdog, %0d cycles", cycle);
  end

  // Each bit known, and the value equal to the expected one.
  task automatic expect_bits(input [31:0] value, input [31:0] expected, input integer width,
                             input [8*16-1:0] name);
    integer bit_i;
    begin
      checks = checks + 1;
      for (bit_i = 0; bit_i < width; bit_i = bit_i + 1) begin
        if (value[bit_i] !== expected[bit_i]) begin
          errors = errors + 1;
          $display("tb_sdf_gl_xreset: cycle %0d (%0s): %0s[%0d] is %b, expected %b", cycle,
                   rst_n ? "after reset" : "in reset", name, bit_i, value[bit_i], expected[bit_i]);
        end
      end
    end
  endtask

  task automatic check_outputs;
    begin
      expect_bits({31'd0, sdf_mclk_out}, 32'd0, 1, "sdf_mclk_out");
      expect_bits(prdata, 32'd0, 32, "PRDATA");
      expect_bits({31'd0, pready}, 32'd1, 1, "PREADY");
      expect_bits({31'd0, pslverr}, 32'd0, 1, "PSLVERR");
      expect_bits({31'd0, sdf_out_valid}, 32'd0, 1, "sdf_out_valid");
      expect_bits({16'd0, sdf_out_data}, 32'd0, 16, "sdf_out_data");
      expect_bits({29'd0, sdf_out_chan}, 32'd0, 3, "sdf_out_chan");
      expect_bits({29'd0, sdf_out_flags}, 32'd0, 3, "sdf_out_flags");
      expect_bits({31'd0, sdf_irq}, 32'd0, 1, "sdf_irq");
    end
  endtask

  // One APB read: setup cycle, then the access cycle (PREADY is 1) with PRDATA and PSLVERR.
  task automatic apb_read(input [11:0] addr, input [31:0] expected, input [8*16-1:0] name);
    begin
      psel  = 1'b1;
      paddr = addr;
      @(negedge clk);
      cycle   = cycle + 1;
      penable = 1'b1;
      // access phase: the values loaded at the end of the setup phase
      expect_bits({31'd0, pready}, 32'd1, 1, "PREADY");
      expect_bits({31'd0, pslverr}, 32'd0, 1, "PSLVERR");
      expect_bits(prdata, expected, 32, name);
      @(negedge clk);
      cycle   = cycle + 1;
      psel    = 1'b0;
      penable = 1'b0;
      paddr   = 12'd0;
      @(negedge clk);
      cycle = cycle + 1;
    end
  endtask

  initial begin
    cycle   = 0;
    checks  = 0;
    errors  = 0;
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = 12'd0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
      if (cycle >= 2) check_outputs();
    end
    rst_n = 1'b1;
    repeat (RUN_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
      check_outputs();
    end
    apb_read(A_ID, ID_VALUE, "ID");
    apb_read(A_STATUS, 32'd0, "STATUS");
    apb_read(A_FIFO_STAT, 32'd0, "FIFO_STAT");
    check_outputs();
    if (errors != 0) begin
      $display("TEST FAILED: sdf_gl_xreset, %0d unknown or wrong output bits in %0d checks",
               errors, checks);
      $fatal(1, "tb_sdf_gl_xreset: FAIL");
    end
    $display("TEST PASSED: sdf_gl_xreset checks=%0d", checks);
    $finish;
  end
endmodule
