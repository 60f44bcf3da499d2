// Yosys gates to kyupy cells

module \$_BUF_ (
    input  wire A,
    output wire Y
);
  BUF1 _TECHMAP_REPLACE_ (
      .i0(A),
      .o (Y)
  );
endmodule

module \$_NOT_ (
    input  wire A,
    output wire Y
);
  INV1 _TECHMAP_REPLACE_ (
      .i0(A),
      .o (Y)
  );
endmodule

module \$_AND_ (
    input  wire A,
    input  wire B,
    output wire Y
);
  AND2 _TECHMAP_REPLACE_ (
      .i0(A),
      .i1(B),
      .o (Y)
  );
endmodule

module \$_NAND_ (
    input  wire A,
    input  wire B,
    output wire Y
);
  NAND2 _TECHMAP_REPLACE_ (
      .i0(A),
      .i1(B),
      .o (Y)
  );
endmodule

module \$_OR_ (
    input  wire A,
    input  wire B,
    output wire Y
);
  OR2 _TECHMAP_REPLACE_ (
      .i0(A),
      .i1(B),
      .o (Y)
  );
endmodule

module \$_NOR_ (
    input  wire A,
    input  wire B,
    output wire Y
);
  NOR2 _TECHMAP_REPLACE_ (
      .i0(A),
      .i1(B),
      .o (Y)
  );
endmodule

module \$_XOR_ (
    input  wire A,
    input  wire B,
    output wire Y
);
  XOR2 _TECHMAP_REPLACE_ (
      .i0(A),
      .i1(B),
      .o (Y)
  );
endmodule

module \$_XNOR_ (
    input  wire A,
    input  wire B,
    output wire Y
);
  XNOR2 _TECHMAP_REPLACE_ (
      .i0(A),
      .i1(B),
      .o (Y)
  );
endmodule

// Yosys $_MUX_ gives B when S is high, as does MUX21 with i2 as select
module \$_MUX_ (
    input  wire A,
    input  wire B,
    input  wire S,
    output wire Y
);
  MUX21 _TECHMAP_REPLACE_ (
      .i0(A),
      .i1(B),
      .i2(S),
      .o (Y)
  );
endmodule

module \$_AOI3_ (
    input  wire A,
    input  wire B,
    input  wire C,
    output wire Y
);
  AOI21 _TECHMAP_REPLACE_ (
      .i0(A),
      .i1(B),
      .i2(C),
      .o (Y)
  );
endmodule

module \$_OAI3_ (
    input  wire A,
    input  wire B,
    input  wire C,
    output wire Y
);
  OAI21 _TECHMAP_REPLACE_ (
      .i0(A),
      .i1(B),
      .i2(C),
      .o (Y)
  );
endmodule

module \$_AOI4_ (
    input  wire A,
    input  wire B,
    input  wire C,
    input  wire D,
    output wire Y
);
  AOI22 _TECHMAP_REPLACE_ (
      .i0(A),
      .i1(B),
      .i2(C),
      .i3(D),
      .o (Y)
  );
endmodule

module \$_OAI4_ (
    input  wire A,
    input  wire B,
    input  wire C,
    input  wire D,
    output wire Y
);
  OAI22 _TECHMAP_REPLACE_ (
      .i0(A),
      .i1(B),
      .i2(C),
      .i3(D),
      .o (Y)
  );
endmodule

module \$_DFF_P_ (
    input  wire C,
    input  wire D,
    output wire Q
);
  DFF _TECHMAP_REPLACE_ (
      .D  (D),
      .CLK(C),
      .Q  (Q)
  );
endmodule

// The asynchronous reset is modelled as a synchronous AND on D, which is
// exact while test mode holds the reset off.
module \$_DFF_PN0_ (
    input  wire C,
    input  wire D,
    input  wire R,
    output wire Q
);
  DFFR _TECHMAP_REPLACE_ (
      .D  (D),
      .RN (R),
      .CLK(C),
      .Q  (Q)
  );
endmodule
