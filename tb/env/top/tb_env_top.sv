// Envelope demodulator top-level bench: runs the program of the test (+case=DIR: prog.txt,
// wave.hex, written by model/env/env_cases.py) on env_top with the stream source, the sink and
// the APB master, and records every transfer, handshake and pin change (+record=FILE) for the
// scoreboard model/env/env_check.py. Plain modules and tasks: Verilator and Icarus 13 run it.
`timescale 1ns / 1ps
module tb_env_top;
  localparam integer WAVE_N = 16384;
  reg         clk;
  reg         rst_n;
  wire        PSEL;
  wire        PENABLE;
  wire        PWRITE;
  wire [11:0] PADDR;
  wire [31:0] PWDATA;
  wire [ 3:0] PSTRB;
  wire [ 2:0] PPROT;
  wire [31:0] PRDATA;
  wire        PREADY;
  wire        PSLVERR;
  wire        env_in_valid;
  wire        env_in_ready;
  wire [15:0] env_in_data;
  wire [ 2:0] env_in_chan;
  wire [ 2:0] env_in_flags;
  wire        env_out_valid;
  wire        env_out_ready;
  wire [15:0] env_out_data;
  wire [ 2:0] env_out_chan;
  wire [ 2:0] env_out_flags;
  wire        env_irq;

  env_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .PSEL         (PSEL),
      .PENABLE      (PENABLE),
      .PWRITE       (PWRITE),
      .PADDR        (PADDR),
      .PWDATA       (PWDATA),
      .PSTRB        (PSTRB),
      .PPROT        (PPROT),
      .PRDATA       (PRDATA),
      .PREADY       (PREADY),
      .PSLVERR      (PSLVERR),
      .env_in_valid (env_in_valid),
      .env_in_ready (env_in_ready),
      .env_in_data  (env_in_data),
      .env_in_chan  (env_in_chan),
      .env_in_flags (env_in_flags),
      .env_out_valid(env_out_valid),
      .env_out_ready(env_out_ready),
      .env_out_data (env_out_data),
      .env_out_chan (env_out_chan),
      .env_out_flags(env_out_flags),
      .env_irq      (env_irq)
  );

  env_tb_src #(
      .WAVE_N(WAVE_N)
  ) src (
      .clk         (clk),
      .env_in_ready(env_in_ready),
      .env_in_valid(env_in_valid),
      .env_in_data (env_in_data),
      .env_in_chan (env_in_chan),
      .env_in_flags(env_in_flags)
  );

  env_tb_sink snk (
      .clk          (clk),
      .env_out_ready(env_out_ready)
  );

  env_tb_apb apb (
      .clk    (clk),
      .PSEL   (PSEL),
      .PENABLE(PENABLE),
      .PWRITE (PWRITE),
      .PADDR  (PADDR),
      .PWDATA (PWDATA),
      .PSTRB  (PSTRB),
      .PPROT  (PPROT),
      .PREADY (PREADY)
  );

  // ---------------------------------------------------------------- clock, watchdog
  initial clk = 1'b0;
  always #6.25 clk = ~clk;

  integer edge_n;
  integer max_cycles;
  integer checks;
  integer errors;
  initial begin
    edge_n = 0;
    checks = 0;
    errors = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
  end

  // ---------------------------------------------------------------- monitor and record
  integer        rec;
  reg            out_seen_q;  // the presented output was seen at an earlier edge (not yet taken)
  integer        out_first;
  reg            ready_q;
  reg            irq_q;
  reg            rst_seen_q;
  reg            out_hold_bad;
  reg     [21:0] out_word_q;
  reg            armed_q;  // pin checks from the first reset release on
  initial begin
    armed_q = 1'b0;
    out_seen_q = 1'b0;
    out_first = 0;
    ready_q = 1'b0;
    irq_q = 1'b0;
    rst_seen_q = 1'b1;
    out_hold_bad = 1'b0;
    out_word_q = 22'd0;
  end

  always @(posedge clk) begin
    edge_n <= edge_n + 1;
    if (edge_n >= max_cycles) begin
      $display("WATCHDOG: %0d cycles without the end of the program", edge_n);
      $display("TEST FAILED (watchdog)");
      $fdisplay(rec, "E %0d watchdog", edge_n);
      $fclose(rec);
      $finish;
    end
    if (rst_n != rst_seen_q) $fdisplay(rec, "X %0d %0d", edge_n, rst_n);
    if (rst_n) armed_q <= 1'b1;
    rst_seen_q <= rst_n;
    // the values seen here are those of the cycle before this edge
    if (armed_q && env_in_valid && env_in_ready)
      $fdisplay(rec, "I %0d %0d %h %0d", edge_n, env_in_chan, env_in_data, env_in_flags);
    if (armed_q && env_in_ready !== ready_q) $fdisplay(rec, "Y %0d %0d", edge_n, env_in_ready);
    ready_q <= env_in_ready;
    if (armed_q && env_irq !== irq_q) $fdisplay(rec, "Q %0d %0d", edge_n, env_irq);
    irq_q <= env_irq;
    // output: the first edge a payload is seen, then its handshake; payload held until then
    if (armed_q && env_out_valid === 1'b1) begin
      if (out_seen_q && out_word_q !== {env_out_flags, env_out_chan, env_out_data}) begin
        $display("ERROR: edge %0d: env_out payload changed before its handshake", edge_n);
        errors = errors + 1;
      end
      checks = checks + 1;
      if (env_out_ready) begin
        $fdisplay(rec, "O %0d %0d %0d %h %0d", edge_n, out_seen_q ? out_first : edge_n,
                  env_out_chan, env_out_data, env_out_flags);
        out_seen_q <= 1'b0;
      end else begin
        if (!out_seen_q) out_first <= edge_n;
        out_seen_q <= 1'b1;
        out_word_q <= {env_out_flags, env_out_chan, env_out_data};
      end
    end else if (out_seen_q && rst_n) begin
      $display("ERROR: edge %0d: env_out_valid fell before its handshake", edge_n);
      errors = errors + 1;
      out_seen_q <= 1'b0;
    end else out_seen_q <= 1'b0;
    if (armed_q && PSEL && PENABLE && PREADY) begin
      if (PWRITE) $fdisplay(rec, "W %0d %h %h %h %0d", edge_n, PADDR, PWDATA, PSTRB, PSLVERR);
      else $fdisplay(rec, "R %0d %h %h %0d", edge_n, PADDR, PRDATA, PSLVERR);
    end
    if (armed_q && !(PSEL && PENABLE) && (PRDATA !== 32'd0 || PSLVERR !== 1'b0)) begin
      $display("ERROR: edge %0d: PRDATA or PSLVERR not zero outside an access", edge_n);
      $fflush(rec);
      errors = errors + 1;
    end
    if (armed_q && PREADY !== 1'b1) begin
      $display("ERROR: edge %0d: PREADY not 1", edge_n);
      errors = errors + 1;
    end
  end

  // ---------------------------------------------------------------- program
  integer fd;
  integer op;
  integer pa;
  integer pb;
  integer pc;
  integer pd;
  integer nread;
  integer quiet;
  integer seed;
  reg [1023:0] case_dir;
  reg [1023:0] rec_path;
  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("ERROR: no +case=DIR");
      $finish;
    end
    if (!$value$plusargs("record=%s", rec_path)) rec_path = "env.rec";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    apb.apb_seed = seed;
    rec = $fopen(rec_path, "w");
    $readmemh({case_dir, "/wave.hex"}, src.src_wave);
    fd = $fopen({case_dir, "/prog.txt"}, "r");
    if (fd == 0) begin
      $display("ERROR: no program in %0s", case_dir);
      $finish;
    end
    $fdisplay(rec, "H seed %0d", seed);
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    op = 1;
    while (op != 0) begin
      nread = $fscanf(fd, "%h %h %h %h %h\n", op, pa, pb, pc, pd);
      if (nread != 5) begin
        $display("ERROR: program line not read (%0d fields)", nread);
        errors = errors + 1;
        op = 0;
      end
      if (op != 1 && op != 2) apb.release_bus;
      case (op)
        0: ;
        1: apb.xfer(1'b1, pa[11:0], pb, pc[3:0]);
        2: apb.xfer(1'b0, pa[11:0], 32'd0, 4'd0);
        3: repeat (pa) @(posedge clk);
        4: src.set_chan(pa, pb, pc, pd);
        5: src.set_jitter(pa, pb, pc);
        6: snk.set_ready(pa, pb);
        7: begin
          // asynchronous assert, away from the clock edge; release on a falling edge
          @(posedge clk);
          #(3);
          rst_n = 1'b0;
          repeat (pa) @(posedge clk);
          @(negedge clk);
          rst_n = 1'b1;
          repeat (4) @(posedge clk);
        end
        8: begin
          // drain: source done and queue empty, then pa quiet cycles without output
          while (src.busy(0)) @(posedge clk);
          quiet = 0;
          while (quiet < pa) begin
            @(posedge clk);
            if (env_out_valid) quiet = 0;
            else quiet = quiet + 1;
          end
        end
        9: apb.apb_idle_max = pa;
        default: begin
          $display("ERROR: unknown program op %0d", op);
          errors = errors + 1;
          op = 0;
        end
      endcase
    end
    repeat (4) @(posedge clk);
    $fflush(rec);
    $fdisplay(rec, "S %0d %0d %0d", src.src_gen_total, src.src_q_max, src.src_overrun);
    $fdisplay(rec, "E %0d", edge_n);
    $fclose(rec);
    if (errors == 0) $display("SIM DONE checks=%0d", checks);
    else $display("SIM FAILED errors=%0d: TEST FAILED (bench)", errors);
    $finish;
  end
endmodule
