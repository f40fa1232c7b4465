// CFO unit bench, shared by the cfo_ tests.
`include "cfo_tb.svh"
