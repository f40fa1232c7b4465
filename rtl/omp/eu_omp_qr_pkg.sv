// Operand and destination selects of the QR operations.
package eu_omp_qr_pkg;

  typedef enum logic [3:0] {
    SrcZero,
    SrcV,
    SrcRt,
    SrcC,
    SrcDinv,
    SrcD2,
    SrcM,
    SrcE,
    SrcDd,
    SrcZt
  } src_e;

endpackage
