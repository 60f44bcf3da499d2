// Memory BIST algorithm table

// Needs MB_ELEMENT_WIDTH from bdf_mbist_defs.vh, included first

// Table operations, read flag and data
localparam integer MB_ALG_OP_BITS = 2;
localparam [1:0] MB_ALG_W0 = 2'b00;
localparam [1:0] MB_ALG_W1 = 2'b01;
localparam [1:0] MB_ALG_R0 = 2'b10;
localparam [1:0] MB_ALG_R1 = 2'b11;
localparam [1:0] MB_ALG_NONE = 2'b00;
localparam integer MB_ALG_OP_READ_BIT = 1;
localparam integer MB_ALG_OP_DATA_BIT = 0;

// Sweep directions, both ways up
localparam MB_ALG_UP = 1'b0;
localparam MB_ALG_DOWN = 1'b1;
localparam MB_ALG_BOTH = MB_ALG_UP;

// Element: direction, index of its last operation, operation i at bits [2i+1:2i]
localparam integer MB_ALG_OP_INDEX_WIDTH = 3;
localparam integer MB_ALG_OP_SLOTS = 8;
localparam integer MB_ALG_OPS_BITS = MB_ALG_OP_SLOTS * MB_ALG_OP_BITS;
localparam integer MB_ALG_ELEMENT_BITS = 1 + MB_ALG_OP_INDEX_WIDTH + MB_ALG_OPS_BITS;
localparam integer MB_ALG_DIRECTION_BIT = MB_ALG_ELEMENT_BITS - 1;
localparam integer MB_ALG_LAST_OP_LSB = MB_ALG_OPS_BITS;

// Algorithm row: index of its last element, element e above it
localparam integer MB_ALG_ELEMENT_SLOTS = 8;
localparam integer MB_ALG_ELEMENTS_LSB = MB_ELEMENT_WIDTH;
localparam integer MB_ALG_ROW_BITS = MB_ELEMENT_WIDTH + MB_ALG_ELEMENT_SLOTS * MB_ALG_ELEMENT_BITS;

// Build one element from its operations in order
function [MB_ALG_ELEMENT_BITS-1:0] mb_alg_element;
  input direction;
  input [MB_ALG_OP_INDEX_WIDTH-1:0] count;
  input [MB_ALG_OP_BITS-1:0] op0;
  input [MB_ALG_OP_BITS-1:0] op1;
  input [MB_ALG_OP_BITS-1:0] op2;
  input [MB_ALG_OP_BITS-1:0] op3;
  input [MB_ALG_OP_BITS-1:0] op4;
  begin
    mb_alg_element = {direction, count - 1'b1, 6'd0, op4, op3, op2, op1, op0};
  end
endfunction

// Build one algorithm row from its elements in order
function [MB_ALG_ROW_BITS-1:0] mb_alg_row;
  input [MB_ELEMENT_WIDTH-1:0] count;
  input [MB_ALG_ELEMENT_BITS-1:0] element0;
  input [MB_ALG_ELEMENT_BITS-1:0] element1;
  input [MB_ALG_ELEMENT_BITS-1:0] element2;
  input [MB_ALG_ELEMENT_BITS-1:0] element3;
  input [MB_ALG_ELEMENT_BITS-1:0] element4;
  input [MB_ALG_ELEMENT_BITS-1:0] element5;
  begin
    mb_alg_row = {
      {(2 * MB_ALG_ELEMENT_BITS) {1'b0}},
      element5,
      element4,
      element3,
      element2,
      element1,
      element0,
      count - 1'b1
    };
  end
endfunction

// MATS+
localparam [MB_ALG_ROW_BITS-1:0] MB_ALG_ROW_MATS_PLUS = mb_alg_row(
    3'd3,
    mb_alg_element(
        MB_ALG_BOTH, 3'd1, MB_ALG_W0, MB_ALG_NONE, MB_ALG_NONE, MB_ALG_NONE, MB_ALG_NONE
    ),
    mb_alg_element(
        MB_ALG_UP, 3'd2, MB_ALG_R0, MB_ALG_W1, MB_ALG_NONE, MB_ALG_NONE, MB_ALG_NONE
    ),
    mb_alg_element(
        MB_ALG_DOWN, 3'd2, MB_ALG_R1, MB_ALG_W0, MB_ALG_NONE, MB_ALG_NONE, MB_ALG_NONE
    ),
    {MB_ALG_ELEMENT_BITS{1'b0}},
    {MB_ALG_ELEMENT_BITS{1'b0}},
    {MB_ALG_ELEMENT_BITS{1'b0}}
);

// March C-
localparam [MB_ALG_ROW_BITS-1:0] MB_ALG_ROW_MARCH_C_MINUS = mb_alg_row(
    3'd6,
    mb_alg_element(
        MB_ALG_BOTH, 3'd1, MB_ALG_W0, MB_ALG_NONE, MB_ALG_NONE, MB_ALG_NONE, MB_ALG_NONE
    ),
    mb_alg_element(
        MB_ALG_UP, 3'd2, MB_ALG_R0, MB_ALG_W1, MB_ALG_NONE, MB_ALG_NONE, MB_ALG_NONE
    ),
    mb_alg_element(
        MB_ALG_UP, 3'd2, MB_ALG_R1, MB_ALG_W0, MB_ALG_NONE, MB_ALG_NONE, MB_ALG_NONE
    ),
    mb_alg_element(
        MB_ALG_DOWN, 3'd2, MB_ALG_R0, MB_ALG_W1, MB_ALG_NONE, MB_ALG_NONE, MB_ALG_NONE
    ),
    mb_alg_element(
        MB_ALG_DOWN, 3'd2, MB_ALG_R1, MB_ALG_W0, MB_ALG_NONE, MB_ALG_NONE, MB_ALG_NONE
    ),
    mb_alg_element(
        MB_ALG_BOTH, 3'd1, MB_ALG_R0, MB_ALG_NONE, MB_ALG_NONE, MB_ALG_NONE, MB_ALG_NONE)
);

// March SS
localparam [MB_ALG_ROW_BITS-1:0] MB_ALG_ROW_MARCH_SS = mb_alg_row(
    3'd6,
    mb_alg_element(
        MB_ALG_BOTH, 3'd1, MB_ALG_W0, MB_ALG_NONE, MB_ALG_NONE, MB_ALG_NONE, MB_ALG_NONE
    ),
    mb_alg_element(
        MB_ALG_UP, 3'd5, MB_ALG_R0, MB_ALG_R0, MB_ALG_W0, MB_ALG_R0, MB_ALG_W1
    ),
    mb_alg_element(
        MB_ALG_UP, 3'd5, MB_ALG_R1, MB_ALG_R1, MB_ALG_W1, MB_ALG_R1, MB_ALG_W0
    ),
    mb_alg_element(
        MB_ALG_DOWN, 3'd5, MB_ALG_R0, MB_ALG_R0, MB_ALG_W0, MB_ALG_R0, MB_ALG_W1
    ),
    mb_alg_element(
        MB_ALG_DOWN, 3'd5, MB_ALG_R1, MB_ALG_R1, MB_ALG_W1, MB_ALG_R1, MB_ALG_W0
    ),
    mb_alg_element(
        MB_ALG_BOTH, 3'd1, MB_ALG_R0, MB_ALG_NONE, MB_ALG_NONE, MB_ALG_NONE, MB_ALG_NONE)
);
