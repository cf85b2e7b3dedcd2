// beat kinds of the inverse column sequencer
localparam KIND_ONLY_LOW = 0;
localparam KIND_FIRST_EVEN = 1;
localparam KIND_EDGE = 2;
localparam KIND_FINAL = 3;
localparam KIND_WRITE_LOW = 4;
localparam KIND_WRITE_PAIR = 5;
localparam KIND_WRITE_ODD = 6;
localparam KIND_EMIT_EVEN = 7;
localparam KIND_EMIT_ODD = 8;
localparam KIND_FIRST_WORD = 9;
localparam KIND_LAST_WORD = 10;
