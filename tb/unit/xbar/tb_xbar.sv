// Unit test of usp_xbar_rd and usp_xbar_wr (spec 4.9, 6.2) under four link masks: the
// trimmed mask, all ones and two fixed random masks. Every present link carries random data
// with its enable high; NONE, codes out of range and absent links give the enable low.
module tb_xbar;
  `include "usp_defs.vh"
  `include "trimmed/usp_link_mask.vh"

  localparam integer NCFG = 4;
  localparam [32:0] MASK_ONES = {33{1'b1}};
  localparam [32:0] MASK_RAND0 = 33'h0_9E37_79B9;
  localparam [32:0] MASK_RAND1 = 33'h1_6C8A_D2F5;
  localparam [NCFG*33-1:0] MASK_LIST = {MASK_RAND1, MASK_RAND0, MASK_ONES, USP_LINK_MASK};
  localparam integer WATCHDOG_CYCLES = 100000;
  localparam integer RANDOM_CYCLES = 10000;

  logic               clk;
  logic               chk_rst_n;
  logic        [63:0] rf_rd_data_d [NCFG];
  logic        [17:0] top_sel_d    [NCFG];
  wire         [95:0] xrd_in_data_d[NCFG];
  wire         [ 5:0] xrd_in_en_d  [NCFG];
  logic        [15:0] mac0_out_q   [NCFG];
  logic        [15:0] mac1_out_q   [NCFG];
  logic        [15:0] alu_out_q    [NCFG];
  logic        [ 8:0] top_wsrc_d   [NCFG];
  wire         [47:0] xwr_wp_data_d[NCFG];
  wire         [ 2:0] xwr_wp_en_d  [NCFG];

  int unsigned        seed;
  int unsigned        check_count;
  int unsigned        cycle_count;

  for (genvar cfg = 0; cfg < NCFG; cfg++) begin : g_cfg
    usp_xbar_rd #(
        .LINK_MASK(MASK_LIST[33*cfg+:33])
    ) u_xbar_rd (
        .rf_rd_data_d (rf_rd_data_d[cfg]),
        .top_sel_d    (top_sel_d[cfg]),
        .xrd_in_data_d(xrd_in_data_d[cfg]),
        .xrd_in_en_d  (xrd_in_en_d[cfg])
    );
    usp_xbar_wr #(
        .LINK_MASK(MASK_LIST[33*cfg+:33])
    ) u_xbar_wr (
        .mac0_out_q   (mac0_out_q[cfg]),
        .mac1_out_q   (mac1_out_q[cfg]),
        .alu_out_q    (alu_out_q[cfg]),
        .top_wsrc_d   (top_wsrc_d[cfg]),
        .xwr_wp_data_d(xwr_wp_data_d[cfg]),
        .xwr_wp_en_d  (xwr_wp_en_d[cfg])
    );
  end

  bind usp_xbar_rd usp_xbar_chk #(
      .LINK_MASK(LINK_MASK)
  ) u_xbar_rd_chk (
      .clk          (tb_xbar.clk),
      .rst_n        (tb_xbar.chk_rst_n),
      .rf_rd_data_d (rf_rd_data_d),
      .top_sel_d    (top_sel_d),
      .xrd_in_data_d(xrd_in_data_d),
      .xrd_in_en_d  (xrd_in_en_d),
      .mac0_out_q   (16'd0),
      .mac1_out_q   (16'd0),
      .alu_out_q    (16'd0),
      .top_wsrc_d   (9'd0),
      .xwr_wp_data_d(48'd0),
      .xwr_wp_en_d  (3'd0)
  );

  bind usp_xbar_wr usp_xbar_chk #(
      .LINK_MASK(LINK_MASK)
  ) u_xbar_wr_chk (
      .clk          (tb_xbar.clk),
      .rst_n        (tb_xbar.chk_rst_n),
      .rf_rd_data_d (64'd0),
      .top_sel_d    (18'd0),
      .xrd_in_data_d(96'd0),
      .xrd_in_en_d  (6'd0),
      .mac0_out_q   (mac0_out_q),
      .mac1_out_q   (mac1_out_q),
      .alu_out_q    (alu_out_q),
      .top_wsrc_d   (top_wsrc_d),
      .xwr_wp_data_d(xwr_wp_data_d),
      .xwr_wp_en_d  (xwr_wp_en_d)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "tb_xbar: watchdog expired");
  end

  function automatic logic [32:0] mask_of(input int cfg);
    return MASK_LIST[33*cfg+:33];
  endfunction

  // Model of one FU-input mux: enable and the read port it selects.
  function automatic logic rd_link_present(input int cfg, input int fu_in, input int code);
    logic [32:0] mask;
    mask = mask_of(cfg);
    if (code < 1 || code > 4) return 1'b0;
    return mask[4*fu_in+code-1];
  endfunction

  function automatic logic wr_link_present(input int cfg, input int wport, input int code);
    logic [32:0] mask;
    mask = mask_of(cfg);
    if (code < 1 || code > 3) return 1'b0;
    return mask[USP_LINK_WR_BASE+3*wport+code-1];
  endfunction

  // Draw a select code among NONE and the present links of one FU input.
  function automatic logic [2:0] random_rd_code(input int cfg, input int fu_in);
    int choices[$];
    choices.push_back(0);
    for (int code = 1; code <= 4; code++)
    if (rd_link_present(cfg, fu_in, code)) choices.push_back(code);
    return 3'(choices[$urandom_range(0, choices.size()-1)]);
  endfunction

  function automatic logic [2:0] random_wr_code(input int cfg, input int wport);
    int choices[$];
    choices.push_back(0);
    for (int code = 1; code <= 3; code++)
    if (wr_link_present(cfg, wport, code)) choices.push_back(code);
    return 3'(choices[$urandom_range(0, choices.size()-1)]);
  endfunction

  task automatic randomize_data();
    for (int cfg = 0; cfg < NCFG; cfg++) begin
      rf_rd_data_d[cfg] = {32'($urandom), 32'($urandom)};
      mac0_out_q[cfg]   = 16'($urandom);
      mac1_out_q[cfg]   = 16'($urandom);
      alu_out_q[cfg]    = 16'($urandom);
    end
  endtask

  task automatic drive_none();
    for (int cfg = 0; cfg < NCFG; cfg++) begin
      top_sel_d[cfg]  = 18'd0;
      top_wsrc_d[cfg] = 9'd0;
    end
  endtask

  // Check every output of every crossbar against the model for the driven codes.
  task automatic check_outputs();
    for (int cfg = 0; cfg < NCFG; cfg++) begin
      logic [47:0] fu_out;
      fu_out = {alu_out_q[cfg], mac1_out_q[cfg], mac0_out_q[cfg]};
      for (int fu_in = 0; fu_in < USP_NFUIN; fu_in++) begin
        int   code;
        logic exp_en;
        code   = int'(top_sel_d[cfg][3*fu_in+:3]);
        exp_en = rd_link_present(cfg, fu_in, code);
        check_count++;
        if (xrd_in_en_d[cfg][fu_in] !== exp_en)
          $fatal(
              1,
              "tb_xbar: mask %0d FU input %0d code %0d: enable %b, expected %b",
              cfg,
              fu_in,
              code,
              xrd_in_en_d[cfg][fu_in],
              exp_en
          );
        if (exp_en) begin
          check_count++;
          if (xrd_in_data_d[cfg][16*fu_in+:16] !== rf_rd_data_d[cfg][16*(code-1)+:16])
            $fatal(
                1,
                "tb_xbar: mask %0d FU input %0d code %0d: data %h, expected %h",
                cfg,
                fu_in,
                code,
                xrd_in_data_d[cfg][16*fu_in+:16],
                rf_rd_data_d[cfg][16*(code-1)+:16]
            );
        end
      end
      for (int wport = 0; wport < USP_NWPORT; wport++) begin
        int   code;
        logic exp_en;
        code   = int'(top_wsrc_d[cfg][3*wport+:3]);
        exp_en = wr_link_present(cfg, wport, code);
        check_count++;
        if (xwr_wp_en_d[cfg][wport] !== exp_en)
          $fatal(
              1,
              "tb_xbar: mask %0d write port %0d code %0d: enable %b, expected %b",
              cfg,
              wport,
              code,
              xwr_wp_en_d[cfg][wport],
              exp_en
          );
        if (exp_en) begin
          check_count++;
          if (xwr_wp_data_d[cfg][16*wport+:16] !== fu_out[16*(code-1)+:16])
            $fatal(
                1,
                "tb_xbar: mask %0d write port %0d code %0d: data %h, expected %h",
                cfg,
                wport,
                code,
                xwr_wp_data_d[cfg][16*wport+:16],
                fu_out[16*(code-1)+:16]
            );
        end
      end
    end
  endtask

  task automatic run_cycle();
    #1;
    check_outputs();
    @(negedge clk);
  endtask

  initial begin
    int present_rd_links;
    int present_wr_links;
    int absent_links;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_count = 0;
    cycle_count = 0;
    chk_rst_n   = 1'b0;
    randomize_data();
    drive_none();
    @(negedge clk);
    chk_rst_n = 1'b1;
    present_rd_links = 0;
    present_wr_links = 0;
    absent_links = 0;

    // NONE everywhere: every enable low.
    for (int trial = 0; trial < 8; trial++) begin
      randomize_data();
      drive_none();
      run_cycle();
    end

    // Directed: each present link alone, a few data patterns each, including all-ones.
    for (int cfg = 0; cfg < NCFG; cfg++) begin
      for (int fu_in = 0; fu_in < USP_NFUIN; fu_in++) begin
        for (int code = 1; code <= 4; code++) begin
          if (rd_link_present(cfg, fu_in, code)) begin
            present_rd_links++;
            for (int trial = 0; trial < 4; trial++) begin
              randomize_data();
              if (trial == 0) rf_rd_data_d[cfg] = {64{1'b1}};
              if (trial == 1) rf_rd_data_d[cfg] = 64'd0;
              drive_none();
              top_sel_d[cfg][3*fu_in+:3] = 3'(code);
              run_cycle();
            end
          end
        end
      end
      for (int wport = 0; wport < USP_NWPORT; wport++) begin
        for (int code = 1; code <= 3; code++) begin
          if (wr_link_present(cfg, wport, code)) begin
            present_wr_links++;
            for (int trial = 0; trial < 4; trial++) begin
              randomize_data();
              if (trial == 0) begin
                mac0_out_q[cfg] = 16'hFFFF;
                mac1_out_q[cfg] = 16'hFFFF;
                alu_out_q[cfg]  = 16'hFFFF;
              end
              drive_none();
              top_wsrc_d[cfg][3*wport+:3] = 3'(code);
              run_cycle();
            end
          end
        end
      end
    end
    // Every link of every mask exactly once (the all-ones mask has 33).
    if (present_rd_links + present_wr_links != $countones(
            USP_LINK_MASK
        ) + 33 + $countones(
            MASK_RAND0
        ) + $countones(
            MASK_RAND1
        ))
      $fatal(1, "tb_xbar: directed link count %0d is wrong", present_rd_links + present_wr_links);
    check_count++;

    // Seeded random: every input and write port of every mask picks a present link or NONE.
    for (int cyc = 0; cyc < RANDOM_CYCLES; cyc++) begin
      randomize_data();
      for (int cfg = 0; cfg < NCFG; cfg++) begin
        for (int fu_in = 0; fu_in < USP_NFUIN; fu_in++)
        top_sel_d[cfg][3*fu_in+:3] = random_rd_code(cfg, fu_in);
        for (int wport = 0; wport < USP_NWPORT; wport++)
        top_wsrc_d[cfg][3*wport+:3] = random_wr_code(cfg, wport);
      end
      run_cycle();
    end

    // Bad input: codes out of range (select 5..7, write source 4..7) give the enable low.
    for (int trial = 0; trial < 200; trial++) begin
      randomize_data();
      for (int cfg = 0; cfg < NCFG; cfg++) begin
        for (int fu_in = 0; fu_in < USP_NFUIN; fu_in++)
        top_sel_d[cfg][3*fu_in+:3] = 3'($urandom_range(5, 7));
        for (int wport = 0; wport < USP_NWPORT; wport++)
        top_wsrc_d[cfg][3*wport+:3] = 3'($urandom_range(4, 7));
      end
      run_cycle();
    end

    // Dedicated absent-link check: a select naming an absent link has no path, enable low.
    for (int cfg = 0; cfg < NCFG; cfg++) begin
      for (int fu_in = 0; fu_in < USP_NFUIN; fu_in++) begin
        for (int code = 1; code <= 4; code++) begin
          if (!rd_link_present(cfg, fu_in, code)) begin
            absent_links++;
            randomize_data();
            drive_none();
            top_sel_d[cfg][3*fu_in+:3] = 3'(code);
            run_cycle();
          end
        end
      end
      for (int wport = 0; wport < USP_NWPORT; wport++) begin
        for (int code = 1; code <= 3; code++) begin
          if (!wr_link_present(cfg, wport, code)) begin
            absent_links++;
            randomize_data();
            drive_none();
            top_wsrc_d[cfg][3*wport+:3] = 3'(code);
            run_cycle();
          end
        end
      end
    end
    if (absent_links + present_rd_links + present_wr_links != NCFG * USP_LINK_W)
      $fatal(1, "tb_xbar: link accounting is wrong");
    check_count++;

    drive_none();
    run_cycle();
    if (check_count == 0) $fatal(1, "tb_xbar: no checks were made");
    $display("TEST PASSED: xbar checks=%0d", check_count);
    $finish;
  end
endmodule
