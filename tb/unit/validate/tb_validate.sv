// Unit test of usp_validate (spec sections 4.1, 4.8, 4.9, 4.10 and 8): the trimmed-mask and the
// all-ones instances against the reference model's vector files (region size RSZ on
// ldr_val_rsz), then directed priority, link and rotation cases and seeded random words against
// a rule model written here from section 8.
module tb_validate;
  `include "usp_defs.vh"
  `include "trimmed/usp_link_mask.vh"

  localparam [32:0] FULL_MASK = {33{1'b1}};
  localparam integer RANDOM_WORDS = 200000;

  logic        [159:0] word_trim;
  logic        [  8:0] index_trim;
  logic        [  9:0] count_trim;
  logic        [  1:0] depth_trim;
  logic        [  8:0] top_end_trim;
  logic        [  5:0] rsz_trim;
  logic        [  3:0] code_trim;
  logic        [159:0] word_full;
  logic        [  8:0] index_full;
  logic        [  9:0] count_full;
  logic        [  1:0] depth_full;
  logic        [  8:0] top_end_full;
  logic        [  5:0] rsz_full;
  logic        [  3:0] code_full;

  int unsigned         seed;
  int unsigned         check_count;
  int unsigned         rot_count;  // checks whose expected code is ROT
  int                  rsz_classes                                     [5] = '{0, 1, 17, 20, 32};

  usp_validate #(
      .LINK_MASK(USP_LINK_MASK)
  ) u_val_trim (
      .ldr_val_word   (word_trim),
      .ldr_val_index  (index_trim),
      .ldr_val_count  (count_trim),
      .ldr_val_depth  (depth_trim),
      .ldr_val_top_end(top_end_trim),
      .ldr_val_rsz    (rsz_trim),
      .val_err_code   (code_trim)
  );

  usp_validate #(
      .LINK_MASK(FULL_MASK)
  ) u_val_full (
      .ldr_val_word   (word_full),
      .ldr_val_index  (index_full),
      .ldr_val_count  (count_full),
      .ldr_val_depth  (depth_full),
      .ldr_val_top_end(top_end_full),
      .ldr_val_rsz    (rsz_full),
      .val_err_code   (code_full)
  );

  // Rule model of section 8, in priority order.
  function automatic logic [3:0] rule_model(input logic [159:0] word, input int index,
                                            input int count, input int depth, input int top_end,
                                            input int rsz, input logic [32:0] mask);
    logic [5:0] reg_code;
    logic [2:0] sel_code;
    logic [2:0] src_code [3];
    logic [5:0] dst_code [3];
    logic [3:0] alu_op;
    logic [1:0] alu_am;
    logic [1:0] seq_op;
    int         loop_end;
    int         step;
    bit         bad;

    for (int port = 0; port < USP_NWPORT; port++) begin
      src_code[port] = word[USP_F_WP_LSB+USP_F_WP_STRIDE*port+:3];
      dst_code[port] = word[USP_F_WP_LSB+USP_F_WP_STRIDE*port+3+:6];
    end
    alu_op = word[USP_F_ALU_LSB+:4];
    alu_am = word[USP_F_ALU_LSB+4+:2];
    seq_op = word[USP_F_SEQ_LSB+:2];
    loop_end = int'(word[USP_F_SEQ_LSB+USP_F_SEQ_END_OFS+:9]);
    step = int'(word[USP_F_ROT_LSB+:USP_F_ROT_W]);

    bad = 1'b0;
    for (int port = 0; port < USP_NRPORT; port++) begin
      reg_code = word[6*port+:6];
      if (reg_code >= 6'd32) bad = 1'b1;
    end
    for (int port = 0; port < USP_NWPORT; port++) if (dst_code[port] >= 6'd32) bad = 1'b1;
    if (bad) return USP_ERR_REG;

    for (int fu_in = 0; fu_in < USP_NFUIN; fu_in++) begin
      sel_code = word[USP_F_SEL_LSB+3*fu_in+:3];
      if (sel_code >= 3'd5) bad = 1'b1;
    end
    for (int port = 0; port < USP_NWPORT; port++) if (src_code[port] >= 3'd4) bad = 1'b1;
    if (bad) return USP_ERR_UNIT;

    for (int fu_in = 0; fu_in < USP_NFUIN; fu_in++) begin
      sel_code = word[USP_F_SEL_LSB+3*fu_in+:3];
      if (sel_code != 3'd0 && !mask[4*fu_in+int'(sel_code)-1]) bad = 1'b1;
    end
    for (int port = 0; port < USP_NWPORT; port++)
    if (src_code[port] != 3'd0 && !mask[24+3*port+int'(src_code[port])-1]) bad = 1'b1;
    if (bad) return USP_ERR_LINK;

    for (int mac = 0; mac < 2; mac++) if (word[69+21*mac+3+:2] == 2'd3) bad = 1'b1;
    if (alu_op >= 4'd12) bad = 1'b1;
    if (alu_am == 2'd3) bad = 1'b1;
    if (alu_am != 2'd0 && alu_op != USP_ALU_LD && alu_op != USP_ALU_ST) bad = 1'b1;
    if (seq_op == 2'd3) bad = 1'b1;
    if (word[USP_F_RSVD_LSB] != 1'b0) bad = 1'b1;
    if (bad) return USP_ERR_OP;

    // A non-zero step needs a region larger than it.
    if (step != 0 && (rsz == 0 || step >= rsz)) return USP_ERR_ROT;

    for (int first = 0; first < USP_NWPORT; first++)
    for (int second = first + 1; second < USP_NWPORT; second++)
    if (src_code[first] != 3'd0 && src_code[second] != 3'd0 && dst_code[first] == dst_code[second])
      bad = 1'b1;
    if (bad) return USP_ERR_WCONF;

    if (seq_op == USP_SEQ_LOOP) begin
      if (loop_end < index + 3) bad = 1'b1;
      if (loop_end > count - 2) bad = 1'b1;
      if (depth >= 1 && loop_end >= top_end) bad = 1'b1;
      if (depth >= 2) bad = 1'b1;
    end
    if (bad) return USP_ERR_LOOP;

    if (seq_op == USP_SEQ_END && index != count - 1) return USP_ERR_END;
    if (index == count - 1 && seq_op != USP_SEQ_END) return USP_ERR_END;
    return USP_ERR_NONE;
  endfunction

  task automatic apply_both(input logic [159:0] word, input int index, input int count,
                            input int depth, input int top_end, input int rsz);
    word_trim    = word;
    index_trim   = 9'(index);
    count_trim   = 10'(count);
    depth_trim   = 2'(depth);
    top_end_trim = 9'(top_end);
    rsz_trim     = 6'(rsz);
    word_full    = word;
    index_full   = 9'(index);
    count_full   = 10'(count);
    depth_full   = 2'(depth);
    top_end_full = 9'(top_end);
    rsz_full     = 6'(rsz);
    #1;
  endtask

  task automatic check_code(input string what, input logic [3:0] got, input logic [3:0] expected,
                            input logic [159:0] word, input int index, input int count,
                            input int depth, input int top_end, input int rsz);
    if (got !== expected)
      $fatal(
          1,
          "%s: word %h index %0d count %0d depth %0d top_end %0d rsz %0d: code %0d expected %0d",
          what,
          word,
          index,
          count,
          depth,
          top_end,
          rsz,
          got,
          expected
      );
    check_count++;
    if (expected == USP_ERR_ROT) rot_count++;
  endtask

  // Both instances against the rule model.
  task automatic check_word(input string what, input logic [159:0] word, input int index,
                            input int count, input int depth, input int top_end, input int rsz);
    apply_both(word, index, count, depth, top_end, rsz);
    check_code({what, " (trimmed)"}, code_trim, rule_model(
               word, index, count, depth, top_end, rsz, USP_LINK_MASK), word, index, count, depth,
               top_end, rsz);
    check_code({what, " (all-ones)"}, code_full, rule_model(
               word, index, count, depth, top_end, rsz, FULL_MASK), word, index, count, depth,
               top_end, rsz);
  endtask

  // Directed check with a code written by hand for each mask.
  task automatic check_fixed(input string what, input logic [159:0] word, input int index,
                             input int count, input int depth, input int top_end,
                             input logic [3:0] exp_trim, input logic [3:0] exp_full,
                             input int rsz = 0);
    apply_both(word, index, count, depth, top_end, rsz);
    check_code({what, " (trimmed)"}, code_trim, exp_trim, word, index, count, depth, top_end, rsz);
    check_code({what, " (all-ones)"}, code_full, exp_full, word, index, count, depth, top_end, rsz);
    if (rule_model(
            word, index, count, depth, top_end, rsz, USP_LINK_MASK
        ) != exp_trim || rule_model(
            word, index, count, depth, top_end, rsz, FULL_MASK
        ) != exp_full)
      $fatal(1, "%s: testbench rule model disagrees with the directed code", what);
  endtask

  // One vector file of the reference model against one instance.
  task automatic run_vectors(input string path, input bit trimmed);
    int           fd;
    int           fields;
    int           lines;
    logic [159:0] word;
    int           index;
    int           count;
    int           depth;
    int           top_end;
    int           rsz;
    int           expected;
    int           rsz_seen [int];
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file %s", path);
    lines = 0;
    while (!$feof(
        fd
    )) begin
      fields =
          $fscanf(fd, "%h %d %d %d %d %d %d\n", word, index, count, depth, top_end, rsz, expected);
      if (fields == 7) begin
        apply_both(word, index, count, depth, top_end, rsz);
        check_code(trimmed ? "vector (trimmed)" : "vector (all-ones)",
                   trimmed ? code_trim : code_full, 4'(expected), word, index, count, depth,
                   top_end, rsz);
        // Two independent readings of section 8 must agree, or one of them is wrong.
        if (rule_model(
                word, index, count, depth, top_end, rsz, trimmed ? USP_LINK_MASK : FULL_MASK
            ) != 4'(expected))
          $fatal(
              1,
              "%s: testbench rule model gives %0d, vector %0d, for %h %0d %0d %0d %0d rsz %0d",
              path,
              rule_model(
                  word, index, count, depth, top_end, rsz, trimmed ? USP_LINK_MASK : FULL_MASK
              ),
              expected,
              word,
              index,
              count,
              depth,
              top_end,
              rsz
          );
        rsz_seen[rsz] = 1;
        lines++;
      end else if (fields > 0) begin
        $fatal(1, "%s: malformed line after %0d vectors", path, lines);
      end else if (fields < 0) begin
        break;
      end else begin
        // Skip anything that is not a vector line.
        void'($fgetc(fd));
      end
    end
    $fclose(fd);
    if (lines == 0) $fatal(1, "%s holds no vectors", path);
    foreach (rsz_classes[index_c])
      if (!rsz_seen.exists(rsz_classes[index_c]))
        $fatal(1, "%s: no vector with RSZ %0d", path, rsz_classes[index_c]);
    $display("%s: %0d vectors", path, lines);
  endtask

  // Field setters for directed words.
  function automatic logic [159:0] with_field(input logic [159:0] word, input int lsb,
                                              input int width, input int value);
    for (int bit_index = 0; bit_index < width; bit_index++) word[lsb+bit_index] = value[bit_index];
    return word;
  endfunction

  function automatic logic [159:0] end_word();
    return with_field(160'd0, USP_F_SEQ_LSB, 2, USP_SEQ_END);
  endfunction

  function automatic logic [159:0] loop_word(input int loop_end);
    logic [159:0] word;
    word = with_field(160'd0, USP_F_SEQ_LSB, 2, USP_SEQ_LOOP);
    return with_field(word, USP_F_SEQ_LSB + USP_F_SEQ_END_OFS, 9, loop_end);
  endfunction

  // A random word biased so that every rule fires sometimes and passes sometimes.
  function automatic logic [159:0] random_word();
    logic [159:0] word;
    int           pick;
    word = 160'd0;
    for (int port = 0; port < USP_NRPORT; port++)
    word = with_field(word, 6 * port, 6, ($urandom % 40 == 0) ? 32 + $urandom % 32 : $urandom % 32);
    for (int fu_in = 0; fu_in < USP_NFUIN; fu_in++) begin
      pick = $urandom % 16;
      word = with_field(
          word,
          USP_F_SEL_LSB + 3 * fu_in,
          3,
          (pick < 8) ? 0 : (pick < 15) ? 1 + $urandom % 4 : 5 + $urandom % 3
      );
    end
    for (int port = 0; port < USP_NWPORT; port++) begin
      pick = $urandom % 16;
      word = with_field(
          word,
          USP_F_WP_LSB + USP_F_WP_STRIDE * port,
          3,
          (pick < 8) ? 0 : (pick < 15) ? 1 + $urandom % 3 : 4 + $urandom % 4
      );
      word = with_field(
          word,
          USP_F_WP_LSB + USP_F_WP_STRIDE * port + 3,
          6,
          ($urandom % 40 == 0) ? 32 + $urandom % 32 : $urandom % 4
      );
    end
    for (int mac = 0; mac < 2; mac++) begin
      word = with_field(word, 69 + 21 * mac, 3, $urandom);
      word = with_field(word, 69 + 21 * mac + 3, 2, ($urandom % 20 == 0) ? 3 : $urandom % 3);
      word = with_field(word, 69 + 21 * mac + 5, 16, $urandom);
    end
    pick = $urandom % 20;
    word = with_field(word, USP_F_ALU_LSB, 4, (pick == 0) ? 12 + $urandom % 4 : $urandom % 12);
    pick = $urandom % 20;
    word = with_field(word, USP_F_ALU_LSB + 4, 2, (pick < 15) ? 0 : $urandom % 4);
    word = with_field(word, USP_F_ALU_LSB + 6, 16, $urandom);
    pick = $urandom % 20;
    word =
        with_field(word, USP_F_SEQ_LSB, 2, (pick < 10) ? 0 : (pick < 15) ? 1 : (pick < 19) ? 2 : 3);
    word = with_field(word, USP_F_SEQ_LSB + 2, 10, $urandom);
    word = with_field(word, USP_F_SEQ_LSB + 12, 9, $urandom % 24);
    pick = $urandom % 4;
    word = with_field(
        word,
        USP_F_ROT_LSB,
        USP_F_ROT_W,
        (pick < 2) ? 0 : (pick == 2) ? 1 + $urandom % 4 : $urandom % 32
    );
    if ($urandom % 30 == 0) word = with_field(word, USP_F_RSVD_LSB, USP_F_RSVD_W, 1);
    return word;
  endfunction

  initial begin
    string         vec_dir;
    logic  [159:0] word;
    int            count;
    int            index;
    int            depth;
    int            top_end;
    int            pick;
    int            step;
    int            rsz;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("vec_dir=%s", vec_dir)) vec_dir = "build/vectors";
    check_count = 0;
    rot_count   = 0;

    // Reference model vectors, one file per mask.
    run_vectors({vec_dir, "/validate_trimmed.txt"}, 1'b1);
    run_vectors({vec_dir, "/validate_full.txt"}, 1'b0);

    // Directed: a legal END as the last word, and a legal no-op elsewhere.
    check_fixed("END last", end_word(), 9, 10, 0, 0, USP_ERR_NONE, USP_ERR_NONE);
    check_fixed("no-op middle", 160'd0, 4, 10, 0, 0, USP_ERR_NONE, USP_ERR_NONE);
    check_fixed("single END", end_word(), 0, 1, 0, 0, USP_ERR_NONE, USP_ERR_NONE);
    check_fixed("END at 511", end_word(), 511, 512, 0, 0, USP_ERR_NONE, USP_ERR_NONE);
    // Links the trimmed build keeps: MAC0.A<-P0, MAC1.A<-P0, ALU.A<-P1, WP0<-MAC0, WP1<-MAC1,
    // WP2<-ALU.
    word = with_field(end_word(), USP_F_SEL_LSB + 3 * USP_IN_MAC0_A, 3, 1);
    word = with_field(word, USP_F_SEL_LSB + 3 * USP_IN_MAC1_A, 3, 1);
    word = with_field(word, USP_F_SEL_LSB + 3 * USP_IN_ALU_A, 3, 2);
    word = with_field(word, USP_F_WP_LSB + 0, 3, USP_WSRC_MAC0);
    word = with_field(word, USP_F_WP_LSB + 3, 6, 1);
    word = with_field(word, USP_F_WP_LSB + 9, 3, USP_WSRC_MAC1);
    word = with_field(word, USP_F_WP_LSB + 12, 6, 2);
    word = with_field(word, USP_F_WP_LSB + 18, 3, USP_WSRC_ALU);
    word = with_field(word, USP_F_WP_LSB + 21, 6, 3);
    check_fixed("trimmed links in the last word", word, 6, 7, 0, 0, USP_ERR_NONE, USP_ERR_NONE);
    // An absent link in the last word: trimmed LINK, all-ones passes.
    check_fixed("absent read link, last word", with_field(end_word(), USP_F_SEL_LSB, 3, 2), 6, 7, 0,
                0, USP_ERR_LINK, USP_ERR_NONE);
    check_fixed("absent read link ALU.B, last word", with_field(
                end_word(), USP_F_SEL_LSB + 3 * USP_IN_ALU_B, 3, 4), 6, 7, 0, 0, USP_ERR_LINK,
                USP_ERR_NONE);
    check_fixed("absent write link WP0<-ALU, last word", with_field(
                end_word(), USP_F_WP_LSB, 3, USP_WSRC_ALU), 6, 7, 0, 0, USP_ERR_LINK, USP_ERR_NONE);
    check_fixed("absent write link WP2<-MAC0, last word", with_field(
                end_word(), USP_F_WP_LSB + 18, 3, USP_WSRC_MAC0), 6, 7, 0, 0, USP_ERR_LINK,
                USP_ERR_NONE);
    // Priority REG > UNIT > LINK > OP > WCONF > LOOP > END: stack the faults, drop one at a time.
    word = with_field(160'd0, 0, 6, 40);  // REG
    word = with_field(word, USP_F_SEL_LSB + 3, 3, 6);  // UNIT
    word = with_field(word, USP_F_SEL_LSB + 6, 3, 2);  // LINK (trimmed)
    word = with_field(word, USP_F_ALU_LSB, 4, 13);  // OP
    word = with_field(word, USP_F_WP_LSB + 0, 3, USP_WSRC_MAC0);  // WCONF with WP1
    word = with_field(word, USP_F_WP_LSB + 3, 6, 7);
    word = with_field(word, USP_F_WP_LSB + 9, 3, USP_WSRC_MAC1);
    word = with_field(word, USP_F_WP_LSB + 12, 6, 7);
    word = with_field(word, USP_F_SEQ_LSB, 2, USP_SEQ_LOOP);  // LOOP end 0 < j+3
    // Index 9 of 10 without END: END fault too.
    check_fixed("priority REG", word, 9, 10, 0, 0, USP_ERR_REG, USP_ERR_REG);
    word = with_field(word, 0, 6, 31);
    check_fixed("priority UNIT", word, 9, 10, 0, 0, USP_ERR_UNIT, USP_ERR_UNIT);
    word = with_field(word, USP_F_SEL_LSB + 3, 3, 0);
    check_fixed("priority LINK", word, 9, 10, 0, 0, USP_ERR_LINK, USP_ERR_OP);
    word = with_field(word, USP_F_SEL_LSB + 6, 3, 1);
    check_fixed("priority OP", word, 9, 10, 0, 0, USP_ERR_OP, USP_ERR_OP);
    word = with_field(word, USP_F_ALU_LSB, 4, 0);
    check_fixed("priority WCONF", word, 9, 10, 0, 0, USP_ERR_WCONF, USP_ERR_WCONF);
    word = with_field(word, USP_F_WP_LSB + 12, 6, 8);
    check_fixed("priority LOOP", word, 9, 10, 0, 0, USP_ERR_LOOP, USP_ERR_LOOP);
    word = with_field(word, USP_F_SEQ_LSB, 2, USP_SEQ_NOP);
    check_fixed("priority END", word, 9, 10, 0, 0, USP_ERR_END, USP_ERR_END);
    // Each OP sub-rule alone.
    check_fixed("OP mac0 ptr 3", with_field(160'd0, 72, 2, 3), 2, 10, 0, 0, USP_ERR_OP, USP_ERR_OP);
    check_fixed("OP mac1 ptr 3", with_field(160'd0, 93, 2, 3), 2, 10, 0, 0, USP_ERR_OP, USP_ERR_OP);
    check_fixed("OP alu op 15", with_field(160'd0, USP_F_ALU_LSB, 4, 15), 2, 10, 0, 0, USP_ERR_OP,
                USP_ERR_OP);
    check_fixed("OP am 3 with ST", with_field(
                with_field(160'd0, USP_F_ALU_LSB, 4, 11), USP_F_ALU_LSB + 4, 2, 3), 2, 10, 0, 0,
                USP_ERR_OP, USP_ERR_OP);
    check_fixed("OP am PINC with ADD", with_field(
                with_field(160'd0, USP_F_ALU_LSB, 4, 1), USP_F_ALU_LSB + 4, 2, 1), 2, 10, 0, 0,
                USP_ERR_OP, USP_ERR_OP);
    check_fixed("am PSET with LD", with_field(
                with_field(160'd0, USP_F_ALU_LSB, 4, 10), USP_F_ALU_LSB + 4, 2, 2), 2, 10, 0, 0,
                USP_ERR_NONE, USP_ERR_NONE);
    check_fixed("OP seq 3", with_field(160'd0, USP_F_SEQ_LSB, 2, 3), 2, 10, 0, 0, USP_ERR_OP,
                USP_ERR_OP);
    check_fixed("OP reserved 159", with_field(160'd0, 159, 1, 1), 2, 10, 0, 0, USP_ERR_OP,
                USP_ERR_OP);
    check_fixed("OP reserved 159 in the last word", with_field(end_word(), USP_F_RSVD_LSB, 1, 1), 9,
                10, 0, 0, USP_ERR_OP, USP_ERR_OP);
    // Rotation step: legal below RSZ, ROT at or above it and with no region; after OP, before
    // WCONF, LOOP and END.
    for (int rsz = 0; rsz <= USP_RSZ_MAX; rsz++) begin
      check_fixed("step 0", 160'd0, 2, 10, 0, 0, USP_ERR_NONE, USP_ERR_NONE, rsz);
      if (rsz > 1)
        check_fixed("step RSZ-1", with_field(160'd0, USP_F_ROT_LSB, USP_F_ROT_W, rsz - 1), 2, 10, 0,
                    0, USP_ERR_NONE, USP_ERR_NONE, rsz);
      if (rsz < 32)
        check_fixed("step RSZ", with_field(160'd0, USP_F_ROT_LSB, USP_F_ROT_W, rsz == 0 ? 1 : rsz),
                    2, 10, 0, 0, USP_ERR_ROT, USP_ERR_ROT, rsz);
      check_fixed("step 31", with_field(160'd0, USP_F_ROT_LSB, USP_F_ROT_W, 31), 2, 10, 0, 0,
                  (rsz == 32) ? USP_ERR_NONE : USP_ERR_ROT,
                  (rsz == 32) ? USP_ERR_NONE : USP_ERR_ROT, rsz);
    end
    word = with_field(end_word(), USP_F_ROT_LSB, USP_F_ROT_W, 20);
    check_fixed("ROT in the last word, RSZ 20", word, 9, 10, 0, 0, USP_ERR_ROT, USP_ERR_ROT, 20);
    check_fixed("step 19 in the last word, RSZ 20", with_field(
                end_word(), USP_F_ROT_LSB, USP_F_ROT_W, 19), 9, 10, 0, 0, USP_ERR_NONE,
                USP_ERR_NONE, 20);
    check_fixed("OP before ROT", with_field(word, USP_F_RSVD_LSB, 1, 1), 9, 10, 0, 0, USP_ERR_OP,
                USP_ERR_OP, 20);
    check_fixed("ROT before END", with_field(160'd0, USP_F_ROT_LSB, USP_F_ROT_W, 5), 9, 10, 0, 0,
                USP_ERR_ROT, USP_ERR_ROT, 0);
    word = with_field(loop_word(4), USP_F_ROT_LSB, USP_F_ROT_W, 17);
    word = with_field(word, USP_F_WP_LSB + 0, 3, USP_WSRC_MAC0);
    word = with_field(word, USP_F_WP_LSB + 3, 6, 7);
    word = with_field(word, USP_F_WP_LSB + 9, 3, USP_WSRC_MAC1);
    word = with_field(word, USP_F_WP_LSB + 12, 6, 7);
    check_fixed("ROT before WCONF and LOOP", word, 2, 10, 0, 0, USP_ERR_ROT, USP_ERR_ROT, 17);
    check_fixed("WCONF once the step fits", word, 2, 10, 0, 0, USP_ERR_WCONF, USP_ERR_WCONF, 18);
    check_fixed("REG wdst with NONE source", with_field(160'd0, USP_F_WP_LSB + 21, 6, 32), 2, 10, 0,
                0, USP_ERR_REG, USP_ERR_REG);
    check_fixed("WCONF needs both sources", with_field(
                with_field(160'd0, USP_F_WP_LSB + 18, 3, 3), USP_F_WP_LSB + 21, 6, 0), 2, 10, 0, 0,
                USP_ERR_NONE, USP_ERR_NONE);
    // Loop bounds: end = j+3 and end = N-2 pass; one beyond fails; nesting rules.
    check_fixed("LOOP end j+3", loop_word(5), 2, 10, 0, 0, USP_ERR_NONE, USP_ERR_NONE);
    check_fixed("LOOP end j+2", loop_word(4), 2, 10, 0, 0, USP_ERR_LOOP, USP_ERR_LOOP);
    check_fixed("LOOP end N-2", loop_word(8), 2, 10, 0, 0, USP_ERR_NONE, USP_ERR_NONE);
    check_fixed("LOOP end N-1", loop_word(9), 2, 10, 0, 0, USP_ERR_LOOP, USP_ERR_LOOP);
    check_fixed("LOOP nested inside", loop_word(7), 3, 10, 1, 8, USP_ERR_NONE, USP_ERR_NONE);
    check_fixed("LOOP nested same end", loop_word(8), 3, 10, 1, 8, USP_ERR_LOOP, USP_ERR_LOOP);
    check_fixed("LOOP third level", loop_word(6), 3, 10, 2, 7, USP_ERR_LOOP, USP_ERR_LOOP);
    check_fixed("LOOP in last word", loop_word(20), 9, 10, 0, 0, USP_ERR_LOOP, USP_ERR_LOOP);
    check_fixed("LOOP first, N=1", loop_word(3), 0, 1, 0, 0, USP_ERR_LOOP, USP_ERR_LOOP);
    check_fixed("END first of 2", end_word(), 0, 2, 0, 0, USP_ERR_END, USP_ERR_END);
    check_fixed("no END last", 160'd0, 0, 1, 0, 0, USP_ERR_END, USP_ERR_END);
    check_fixed("END middle", end_word(), 5, 512, 0, 0, USP_ERR_END, USP_ERR_END);

    // Seeded random words with random loader context.
    for (int iteration = 0; iteration < RANDOM_WORDS; iteration++) begin
      word = random_word();
      count = ($urandom % 4 == 0) ? 1 + $urandom % 512 : 1 + $urandom % 24;
      index = ($urandom % 4 == 0) ? count - 1 : $urandom % count;
      depth = $urandom % 3;
      top_end = (depth == 0) ? $urandom % 512 : index + $urandom % (count + 2 - index);
      if (top_end > 511) top_end = 511;
      // Random selects so that the loop end lands near the interesting bounds.
      if ($urandom % 2 == 0)
        word = with_field(word, USP_F_SEQ_LSB + 12, 9, index + $urandom % (count + 3 - index));
      // Region size: the edges often, and often just around the step of the word.
      pick = $urandom % 8;
      step = int'(word[USP_F_ROT_LSB+:USP_F_ROT_W]);
      rsz = (pick == 0) ? 0 : (pick == 1) ? 32 : (pick == 2) ? step : (pick == 3) ? step + 1 :
          (pick == 4) ? 1 : $urandom % 33;
      if (rsz > USP_RSZ_MAX) rsz = USP_RSZ_MAX;
      check_word("random", word, index, count, depth, top_end, rsz);
    end

    if (check_count == 0 || rot_count == 0) $fatal(1, "no checks ran, or none of rule ROT");
    $display("TEST PASSED: validate checks=%0d rot=%0d", check_count, rot_count);
    $finish;
  end

endmodule
