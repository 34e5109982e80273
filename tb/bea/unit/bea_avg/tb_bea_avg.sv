// Unit test of bea_avg (band-energy alarm specification, sections 5.2, 5.4, 7 and 10.5): frame
// results of random channels, energies up to 2^35, shifts 0..7, bad frames, EN falling and
// rising (PRIMED), MAXCLR writes at every distance from the update edge U. The ENERGY, AVG and
// MAX rows live in the bench's model of bea_mem; every row write at U, PRIMED, the pending
// clears and the result to bea_level are compared with a reference of the specification's
// formulas. Built with BEA_AVG_RECLEAR (unit test bea_avg_clr) it also clears bands again
// while their first clear is pending, at every distance from U.
`timescale 1ns / 1ps
module tb_bea_avg;
  `include "bea_unit.svh"
  logic top_frm_valid;
  logic [2:0] top_frm_chan;
  logic top_frm_bad;
  logic [287:0] top_frm_energy;
  logic [63:0] top_frm_row;
  logic [7:0] regs_en;
  logic regs_maxclr_wr;
  logic [2:0] regs_maxclr_chan;
  logic [7:0] regs_maxclr_mask;
  logic [2047:0] mem_band_cfg;
  logic [287:0] mem_avg_row;
  logic [287:0] mem_max_row;
  logic [63:0] avg_wr_sel;
  logic [287:0] avg_wr_e;
  logic [287:0] avg_wr_avg;
  logic [287:0] avg_wr_max;
  logic [7:0] avg_primed_q;
  logic [63:0] avg_clr_q;
  logic avg_out_valid_q;
  logic [2:0] avg_out_chan_q;
  logic avg_out_bad_q;
  logic [287:0] avg_out_avg_q;
  logic [127:0] avg_out_sel;

  bea_avg u_dut (.*);

  // ------------------------------------------------------------ bea_mem model (rows)
  logic [35:0] m_avg[0:7][0:7];
  logic [35:0] m_max[0:7][0:7];
  // the rows selected by top_frm_row: column b is the OR over the selected rows
  always_comb begin
    integer b;
    integer r;
    mem_avg_row = '0;
    mem_max_row = '0;
    for (r = 0; r < 8; r = r + 1)
    for (b = 0; b < 8; b = b + 1)
    if (top_frm_row[8*r+b]) begin
      mem_avg_row[36*b+:36] = mem_avg_row[36*b+:36] | m_avg[r][b];
      mem_max_row[36*b+:36] = mem_max_row[36*b+:36] | m_max[r][b];
    end
  end

  // ------------------------------------------------------------ reference
  logic primed[0:7];
  integer clr_edge[0:7][0:7];  // edge of the oldest pending MAXCLR, -1 none
  integer clr_last[0:7][0:7];  // edge of the latest MAXCLR
  integer upd_edge;  // U of the frame in a2, -1 none
  logic [2:0] upd_chan;
  logic upd_bad;
  logic [35:0] upd_e[0:7];
  logic [7:0] en_prev;  // EN in the cycle that ends at this edge
  integer updates, clears_taken, clears_late, bad_frames, unprimed;
  logic [35:0] out_avg[0:7];
  logic out_pending;
  logic [2:0] out_chan;
  logic out_bad;

  function automatic logic [35:0] new_avg(input logic [35:0] old, input logic [35:0] e,
                                          input integer a);
    longint diff;
    diff = longint'(e) - longint'(old);
    new_avg = longint'(old) + (diff >>> a);
  endfunction

  always @(posedge clk) begin
    integer b;
    integer c;
    integer a;
    logic [35:0] exp_avg;
    logic [35:0] exp_max;
    logic take;
    if (!rst_n) begin
      for (c = 0; c < 8; c = c + 1) begin
        primed[c] = 1'b0;
        for (b = 0; b < 8; b = b + 1) clr_edge[c][b] = -1;
      end
      upd_edge = -1;
      out_pending = 1'b0;
    end else begin
      // the result to bea_level (the cycle after U)
      if (out_pending) begin
        #0;
      end
      // edge U of the frame taken two edges ago: the row write happens at this edge
      if (upd_edge == tb_cycle) begin
        check(avg_wr_sel == (upd_bad ? 64'd0 : 64'hFF << (8 * upd_chan)), $sformatf(
              "avg_wr_sel %h for a %s frame of channel %0d",
              avg_wr_sel,
              upd_bad ? "bad" : "good",
              upd_chan
              ));
        if (!upd_bad) begin
          for (b = 0; b < 8; b = b + 1) begin
            a = mem_band_cfg[32*(8*upd_chan+b)+11+:3];
            exp_avg = primed[upd_chan] ? new_avg(m_avg[upd_chan][b], upd_e[b], a) : upd_e[b];
            take = clr_edge[upd_chan][b] >= 0 && clr_edge[upd_chan][b] <= tb_cycle - 2;
            exp_max = (!primed[upd_chan] || take) ? upd_e[b] :
                (upd_e[b] > m_max[upd_chan][b] ? upd_e[b] : m_max[upd_chan][b]);
            check(avg_wr_e[36*b+:36] == upd_e[b], "ENERGY write");
            check(avg_wr_avg[36*b+:36] == exp_avg, $sformatf(
                  "AVG write band %0d: %0d, expected %0d (old %0d, E %0d, A %0d, primed %b)",
                  b,
                  avg_wr_avg[36*b+:36],
                  exp_avg,
                  m_avg[upd_chan][b],
                  upd_e[b],
                  a,
                  primed[upd_chan]
                  ));
            if (clr_edge[upd_chan][b] < 0 || take)
              check(avg_wr_max[36*b+:36] == exp_max, $sformatf(
                    "MAX write band %0d: %0d, expected %0d", b, avg_wr_max[36*b+:36], exp_max));
            else clears_late = clears_late + 1;
            if (take) begin
              // a clear written at U - 1 or U stays pending for the next spectrum
              clr_edge[upd_chan][b] = (clr_last[upd_chan][b] >= tb_cycle - 1) ?
                  clr_last[upd_chan][b] : -1;
              if (clr_edge[upd_chan][b] >= 0) clears_late = clears_late + 1;
              clears_taken = clears_taken + 1;
            end
            if (!primed[upd_chan]) unprimed = unprimed + 1;
            m_avg[upd_chan][b] = avg_wr_avg[36*b+:36];
            m_max[upd_chan][b] = avg_wr_max[36*b+:36];
            out_avg[b] = exp_avg;
          end
          if (regs_en[upd_chan]) primed[upd_chan] = 1'b1;
          updates = updates + 1;
        end else begin
          check(avg_wr_sel == 64'd0, "row write for a bad frame");
          bad_frames = bad_frames + 1;
        end
        out_pending = 1'b1;
        out_chan = upd_chan;
        out_bad = upd_bad;
        upd_edge = -1;
      end else begin
        check(avg_wr_sel == 64'd0, "row write without a frame");
      end
      // a frame presented in this cycle (a1 at this edge, U at the next)
      if (top_frm_valid) begin
        // (the rows are read through top_frm_row)
        upd_edge = tb_cycle + 1;
        upd_chan = top_frm_chan;
        upd_bad  = top_frm_bad;
        for (b = 0; b < 8; b = b + 1) upd_e[b] = top_frm_energy[36*b+:36];
      end
      // MAXCLR writes at this edge
      if (regs_maxclr_wr)
        for (b = 0; b < 8; b = b + 1)
        if (regs_maxclr_mask[b]) begin
          if (clr_edge[regs_maxclr_chan][b] < 0) clr_edge[regs_maxclr_chan][b] = tb_cycle;
          clr_last[regs_maxclr_chan][b] = tb_cycle;
        end
      // EN low in the cycle ending here clears PRIMED (wins over the update)
      for (c = 0; c < 8; c = c + 1) if (!regs_en[c]) primed[c] = 1'b0;
    end
  end

  // compare the flops after each edge
  always @(posedge clk) begin
    integer b;
    integer c;
    logic [63:0] clr_exp;
    logic [127:0] sel_exp;
    #1;
    if (rst_n && tb_cycle > 4) begin
      for (c = 0; c < 8; c = c + 1) begin
        check(avg_primed_q[c] == primed[c], $sformatf(
              "PRIMED[%0d] %b, expected %b", c, avg_primed_q[c], primed[c]));
        for (b = 0; b < 8; b = b + 1) clr_exp[8*c+b] = clr_edge[c][b] >= 0;
      end
      check(avg_clr_q == clr_exp, $sformatf("clears pending %h, expected %h", avg_clr_q, clr_exp));
      check(avg_out_valid_q == out_pending, "avg_out_valid_q");
      // threshold row selects: the spectrum's row, bands with BEN = 1 only (a disabled band
      // reads 0); without a result they follow the channel last in a1 and are not compared
      if (out_pending && !out_bad) begin
        sel_exp = 128'd0;
        for (b = 0; b < 8; b = b + 1)
        if (mem_band_cfg[32*(8*out_chan+b)+10]) sel_exp[16*out_chan+2*b+:2] = 2'b11;
        check(
            avg_out_sel == sel_exp, $sformatf(
            "threshold row selects %h for channel %0d, expected %h", avg_out_sel, out_chan, sel_exp
            ));
      end
      if (out_pending) begin
        check(avg_out_chan_q == out_chan && avg_out_bad_q == out_bad, "avg_out channel, bad");
        if (!out_bad)
          for (b = 0; b < 8; b = b + 1)
          check(avg_out_avg_q[36*b+:36] == out_avg[b], $sformatf("avg_out band %0d", b));
        out_pending = 1'b0;
      end
    end
  end

  // ------------------------------------------------------------ stimulus
  integer last_seen[0:7];

  function automatic logic [35:0] rnd_energy();
    case (rnd() % 6)
      0: rnd_energy = 36'h8_0000_0000;  // 2^35: 32 bins of -32768
      1: rnd_energy = rnd() % 5000;
      default: rnd_energy = {rnd(), rnd()} % 36'h8_0000_0001;
    endcase
  endfunction

  initial begin
    integer n;
    integer c;
    integer b;
    logic   pend;
    updates = 0;
    clears_taken = 0;
    clears_late = 0;
    bad_frames = 0;
    unprimed = 0;
    for (c = 0; c < 8; c = c + 1) last_seen[c] = -100;
    top_frm_valid = 1'b0;
    top_frm_chan = 3'd0;
    top_frm_bad = 1'b0;
    top_frm_energy = '0;
    top_frm_row = '0;
    regs_en = 8'hFF;
    regs_maxclr_wr = 1'b0;
    regs_maxclr_chan = 3'd0;
    regs_maxclr_mask = 8'd0;
    for (n = 0; n < 64; n = n + 1) mem_band_cfg[32*n+:32] = {rnd()};
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    for (n = 0; n < 6000; n = n + 1) begin
      @(posedge clk);
      top_frm_valid <= 1'b0;
      top_frm_chan <= 3'd0;
      top_frm_bad <= 1'b0;
      top_frm_energy <= '0;
      top_frm_row <= 64'd0;
      regs_maxclr_wr <= 1'b0;
      c = rnd() % 8;
      if (rnd() % 100 < 45 && tb_cycle - last_seen[c] >= 17) begin
        last_seen[c] = tb_cycle;
        top_frm_valid <= 1'b1;
        top_frm_chan  <= c;
        top_frm_row   <= 64'hFF << (8 * c);
        top_frm_bad   <= rnd() % 100 < 10;
        for (b = 0; b < 8; b = b + 1) top_frm_energy[36*b+:36] <= rnd_energy();
      end
      // MAXCLR of any channel, enabled or not (a clear stays pending while EN is 0). A second
      // clear of a band while its first is pending is the bea_avg_clr variant's
      // (BEA_AVG_RECLEAR); this one writes only channels with no clear pending.
      c = rnd() % 8;
      pend = 1'b0;
      for (b = 0; b < 8; b = b + 1) pend = pend || clr_edge[c][b] >= 0;
`ifdef BEA_AVG_RECLEAR
      pend = 1'b0;
`endif
      if (rnd() % 100 < 8 && !pend) begin
        regs_maxclr_wr   <= 1'b1;
        regs_maxclr_chan <= c;
        regs_maxclr_mask <= rnd();
      end
      // EN toggles (a clear stays pending while EN is 0), averaging shifts while off
      if (rnd() % 100 < 2) begin
        c = rnd() % 8;
        // settings are locked while EN is 1 (section 9.1): they change only while it is 0,
        // with no frame of the channel in flight
        if (tb_cycle - last_seen[c] > 5) begin
          regs_en[c] <= !regs_en[c];
          if (!regs_en[c]) for (b = 0; b < 8; b = b + 1) mem_band_cfg[32*(8*c+b)+11+:3] <= rnd();
        end
      end
      if (n == 3000) begin
        @(posedge clk);
        top_frm_valid <= 1'b0;
        #2;
        rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #2;
        rst_n = 1'b1;
      end
    end
    @(posedge clk);
    top_frm_valid <= 1'b0;
    repeat (5) @(posedge clk);
    check(updates > 1000 && clears_taken > 100 && bad_frames > 100 && unprimed > 30, $sformatf(
          "too little exercised: %0d updates %0d clears %0d bad %0d first",
          updates,
          clears_taken,
          bad_frames,
          unprimed
          ));
`ifdef BEA_AVG_RECLEAR
    pass("bea_avg_clr");
`else
    pass("bea_avg");
`endif
  end
endmodule
