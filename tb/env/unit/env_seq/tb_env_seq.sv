// Unit bench of env_seq (envelope demodulator specification, sections 6, 8.2 and 12.3): random
// configurations and a saturating or sparse input head, against the microsequence of 6.2: the
// take spacing T of table 6.3 (1 for a dropped sample), every op's cycle, coefficient source and
// index, sign, first/last and write tag, the final value in cycle E + 1 with its channel,
// restart, D and S; the final value is the MAC result (or the demodulator output for ABS and
// AMAG without low-pass) of cycle Yf. The sequencer checker env_seq_chk is bound in.
`timescale 1ns / 1ps
module tb_env_seq;
  `include "env_unit.svh"
  logic in_valid_q = 0, seq_pop;
  logic [15:0] in_data_q = 0;
  logic [2:0] in_chan_q = 0, in_flags_q = 0;
  logic [7:0] regs_en = 0, regs_start = 0;
  logic [15:0] regs_mode = 0, regs_prof = 0, regs_nlp = 0;
  logic [23:0] regs_nbp = 0;
  logic [47:0] regs_dm1 = 0;
  logic [39:0] regs_shift = 0;
  logic [19:0] mac_res_q = 0, dem_d = 0;
  logic mac_res_valid_q = 0, mac_sat_q = 0, dem_sat = 0, cor_sat_q = 0, cor_valid_q = 0;
  logic seq_op_valid_q, seq_op_first_q, seq_op_last_q, seq_op_neg_q, seq_op_dzero_q, seq_op_wr_q;
  logic [1:0] seq_op_csel_q, seq_mode_q, seq_prof_q;
  logic [2:0] seq_op_dsel_q, seq_hil_idx_q, seq_chan_q, seq_fin_chan_q;
  logic [6:0] seq_op_waddr_q, seq_cmem_addr_q, seq_smem_raddr_q, seq_smem_waddr;
  logic seq_smem_wr_en, seq_hil_rd_q, seq_hil_i_rd_q, seq_dl_wr_q, seq_u_src_q, seq_dem_ld_q;
  logic seq_cor_go_q, seq_fin_valid_q, seq_fin_sat_q, seq_fin_gap_q, seq_fin_restart_q, seq_busy_q;
  logic [4:0] seq_wp_q, seq_cnt_q, seq_fin_shift_q;
  logic [15:0] seq_x_q;
  logic [19:0] seq_fin_data_q;
  logic [ 5:0] seq_fin_dm1_q;
  env_seq u_dut (.*);
  bind env_seq env_seq_chk u_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_pop       (seq_pop),
      .in_valid_q    (in_valid_q),
      .seq_op_valid_q(seq_op_valid_q),
      .seq_op_first_q(seq_op_first_q),
      .seq_op_last_q (seq_op_last_q),
      .seq_op_wr_q   (seq_op_wr_q),
      .seq_busy_q    (seq_busy_q)
  );

  // schedule of 6.2
  function automatic void sched(input int mode, nbp, nlp, output int u, dd, s1, yf, e, t, ops);
    int h, last;
    h = mode == 2 ? 8 : 0;
    u = nbp >= 1 ? h + 5 * nbp + 4 : 0;
    dd = mode == 0 ? u + 1 : mode == 1 ? u + 5 : 28;
    last = mode == 1 ? u : h + 5 * nbp - 1;
    s1 = (last + 1 > dd - 4) ? last + 1 : dd - 4;
    yf = nlp >= 1 ? s1 + 5 * nlp + 4 : dd;
    e = yf;
    if (nbp >= 1 && u > e) e = u;
    if (mode == 2 && (u > 9 ? u : 9) > e) e = u > 9 ? u : 9;
    t   = e + 2;
    ops = 5 * nbp + 5 * nlp + (mode == 1 ? 1 : 0) + (mode == 2 ? 8 : 0);
  endfunction

  // expected op of cycle k of a sample: returns 1 when an op issues
  function automatic bit exp_op(input int k, mode, prof, nbp, nlp, output int csel, addr,
                                output bit neg, first, last);
    int u, dd, s1, yf, e, t, ops, h;
    int slotk[5] = '{1, 2, 3, 4, 0};
    sched(mode, nbp, nlp, u, dd, s1, yf, e, t, ops);
    h = mode == 2 ? 8 : 0;
    neg = 0;
    addr = 0;
    if (mode == 2 && k < 8) begin
      csel  = 1;
      first = k == 0;
      last  = k == 7;
      addr  = k;
      return 1;
    end
    if (k >= h && k < h + 5 * nbp) begin
      csel  = 0;
      addr  = 30 * prof + 5 * ((k - h) / 5) + slotk[(k-h)%5];
      neg   = ((k - h) % 5 == 2) || ((k - h) % 5 == 3);
      first = (k - h) % 5 == 0;
      last  = (k - h) % 5 == 4;
      return 1;
    end
    if (mode == 1 && k == u) begin
      csel  = 2;
      first = 1;
      last  = 1;
      return 1;
    end
    if (k >= s1 && k < s1 + 5 * nlp) begin
      csel  = 0;
      addr  = 30 * prof + 5 * (4 + (k - s1) / 5) + slotk[(k-s1)%5];
      neg   = ((k - s1) % 5 == 2) || ((k - s1) % 5 == 3);
      first = (k - s1) % 5 == 0;
      last  = (k - s1) % 5 == 4;
      return 1;
    end
    return 0;
  endfunction

  int cur_mode, cur_prof, cur_nbp, cur_nlp, cur_take, cur_yf, cur_e, cur_t, cur_ch;
  bit cur_on, cur_drop, cur_restart;
  int last_take, last_t;
  int n_ops, n_fin, n_take, n_drop;
  logic [19:0] hold_res, hold_d;
  bit started[8];
  typedef struct {
    int due;
    logic [2:0] ch;
    logic restart;
    logic [5:0] dm1;
    logic [4:0] sh;
    logic gap;
    int mode, nlp, yf;
  } fin_t;
  fin_t fins[$];

  task automatic configure();
    for (int c = 0; c < 8; c++) begin
      regs_mode[2*c+:2]  = 2'(urand(3));
      regs_prof[2*c+:2]  = 2'(urand(4));
      regs_nbp[3*c+:3]   = 3'(urand(5));
      regs_nlp[2*c+:2]   = 2'(urand(3));
      regs_dm1[6*c+:6]   = 6'(urand(64));
      regs_shift[5*c+:5] = 5'(urand(26));
    end
  endtask

  initial begin
    int u, dd, s1, yf, e, t, ops, cs, ad;
    bit ng, fi, la;
    cur_on = 0;
    last_take = -1000;
    n_ops = 0;
    n_fin = 0;
    n_take = 0;
    n_drop = 0;
    for (int c = 0; c < 8; c++) started[c] = 0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1;
    configure();
    @(posedge clk);
    #1;
    for (int k = 0; k < 60000; k++) begin
      int kk;
      // settings change only with every channel stopped and idle, between epochs
      regs_start = 0;
      if (k % 5000 == 0) begin
        regs_en = 0;
      end else if (k % 5000 == 60) begin
        configure();
        regs_en = 8'($random(seed)) | 8'h01;
        regs_start = regs_en;
        for (int c = 0; c < 8; c++) if (regs_en[c]) started[c] = 0;
      end
      // the head: saturating in some epochs, sparse in others
      if (!in_valid_q || seq_pop) begin
        in_valid_q = (k % 5000 < 61) ? 1'b0 : ((k / 5000) % 2 == 0) ? 1'b1 : urand(60) == 0;
        in_chan_q  = 3'(urand(8));
        in_data_q  = 16'($random(seed));
        in_flags_q = 3'($random(seed));
      end
      // MAC and demodulator outputs: random, held from the sample's cycle Yf on
      kk = cur_on ? k - cur_take - 2 : -1;
      if (!(cur_on && !cur_drop && kk >= cur_yf)) begin
        mac_res_q = 20'($random(seed));
        dem_d = 20'($random(seed));
      end
      mac_res_valid_q = urand(2);
      #1;
      // ops of the sample in process: cycle kk = k - take - 2 (set-up cycle, then cycle 0)
      if (seq_op_valid_q) n_ops++;
      if (cur_on && !cur_drop && kk >= 0 && kk <= cur_e) begin
        bit want;
        want = exp_op(kk, cur_mode, cur_prof, cur_nbp, cur_nlp, cs, ad, ng, fi, la);
        check(seq_op_valid_q == want, $sformatf(
              "cycle %0d of (%0d %0d %0d): op valid %b, model %b",
              kk,
              cur_mode,
              cur_nbp,
              cur_nlp,
              seq_op_valid_q,
              want
              ));
        if (want && seq_op_valid_q) begin
          check(
              seq_op_csel_q == 2'(cs) && seq_op_first_q == fi && seq_op_last_q == la &&
                (cs != 0 || (seq_cmem_addr_q == 7'(ad) && seq_op_neg_q == ng)) &&
                (cs != 1 || (seq_hil_rd_q && seq_hil_idx_q == 3'(ad))),
              $sformatf(
              "cycle %0d of (%0d %0d %0d): csel %0d addr %0d neg %b first %b last %b, model %0d %0d %b %b %b",
              kk,
              cur_mode,
              cur_nbp,
              cur_nlp,
              seq_op_csel_q,
              seq_cmem_addr_q,
              seq_op_neg_q,
              seq_op_first_q,
              seq_op_last_q,
              cs,
              ad,
              ng,
              fi,
              la
              ));
          if (la) check(seq_op_wr_q == (cs == 0), "write tag: section sums only");
        end
        if (kk == cur_yf) begin
          hold_res = mac_res_q;
          hold_d   = dem_d;
        end
      end
      // final values
      if (fins.size() > 0 && fins[0].due == k) begin
        logic [19:0] fexp;
        fexp = (fins[0].nlp == 0 && fins[0].mode != 1) ? hold_d : hold_res;
        check(
            seq_fin_valid_q && seq_fin_chan_q == fins[0].ch &&
              seq_fin_restart_q == fins[0].restart && seq_fin_dm1_q == fins[0].dm1 &&
              seq_fin_shift_q == fins[0].sh && seq_fin_gap_q == fins[0].gap &&
              seq_fin_data_q == fexp,
            $sformatf(
            "final: valid %b ch %0d restart %b D-1 %0d S %0d gap %b f %h, model ch %0d %b %0d %0d %b %h",
            seq_fin_valid_q,
            seq_fin_chan_q,
            seq_fin_restart_q,
            seq_fin_dm1_q,
            seq_fin_shift_q,
            seq_fin_gap_q,
            seq_fin_data_q,
            fins[0].ch,
            fins[0].restart,
            fins[0].dm1,
            fins[0].sh,
            fins[0].gap,
            fexp
            ));
        void'(fins.pop_front());
        n_fin++;
      end else check(!seq_fin_valid_q, "seq_fin_valid_q without a sample");
      // a take at the edge that ends this cycle
      if (seq_pop) begin
        check(in_valid_q, "pop of an empty head");
        if (k > 5 && last_take >= 0)
          check(k - last_take >= last_t, $sformatf(
                "take %0d cycles after the previous, T %0d", k - last_take, last_t));
        if (in_valid_q && cur_on && k - last_take > last_t && (k / 5000) % 2 == 0 && k % 5000 > 70)
          check(0, $sformatf(
                "take %0d cycles after the previous with T %0d and a sample waiting",
                k - last_take,
                last_t
                ));
        cur_ch   = in_chan_q;
        cur_drop = !regs_en[cur_ch];
        cur_mode = regs_mode[2*cur_ch+:2];
        cur_prof = regs_prof[2*cur_ch+:2];
        cur_nbp  = regs_nbp[3*cur_ch+:3];
        cur_nlp  = regs_nlp[2*cur_ch+:2];
        sched(cur_mode, cur_nbp, cur_nlp, u, dd, s1, yf, e, t, ops);
        cur_yf = yf;
        cur_e = e;
        cur_take = k;
        cur_on = 1;
        last_take = k;
        last_t = cur_drop ? 1 : t;
        n_take++;
        if (cur_drop) n_drop++;
        else begin
          fin_t f;
          f.due = k + e + 3;
          f.ch = cur_ch;
          f.restart = !started[cur_ch];
          started[cur_ch] = 1;
          f.dm1 = regs_dm1[6*cur_ch+:6];
          f.sh = regs_shift[5*cur_ch+:5];
          f.gap = in_flags_q[1];
          f.mode = cur_mode;
          f.nlp = cur_nlp;
          f.yf = yf;
          fins.push_back(f);
        end
      end
      @(posedge clk);
      #1;
    end
    check(n_take > 2000 && n_drop > 100 && n_fin > 1000, $sformatf(
          "takes %0d drops %0d finals %0d", n_take, n_drop, n_fin));
    finish_test("env_seq");
  end
endmodule
