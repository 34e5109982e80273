// ubiety-spectra program loader state encodings (specification sections 6.10 and 7).
localparam [2:0] LDR_ST_IDLE = 3'd0;  // no load in progress
localparam [2:0] LDR_ST_HDR = 3'd1;  // header bursts: magic, version, N, coefficient counts
localparam [2:0] LDR_ST_INSTR = 3'd2;  // instruction words: assemble, validate, write IMEM
localparam [2:0] LDR_ST_COEF = 3'd3;  // coefficient words: one coefficient write per cycle
localparam [2:0] LDR_ST_FIN = 3'd4;  // last memory write in flight, done follows
localparam [2:0] LDR_ST_STOP = 3'd5;  // failure or abort: drain the outstanding burst
