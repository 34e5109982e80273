// Concurrent-SVA twin, run in Verilator, of formal/lsc_latency_props.sv: the proof's wiring
// (formal/lsc_core.svh) with random vectors (sparse differences), compare enables, masks and
// legal self-tests; the twin's assertions, the wiring's assumptions and lemma checked every cycle.
`timescale 1ns / 1ps
module tb_lsc_formal_sva_latency;
  `include "lsc_unit_common.svh"
  localparam integer PROPS = 0;
  `include "lsc_formal_sva_bench.svh"
endmodule
