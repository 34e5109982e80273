// Time unit of the gate-level benches, whose own files carry none (the cell models use 1 ns).
`timescale 1ns / 1ps
