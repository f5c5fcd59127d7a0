// CORDIC angle table, written by gen_cg_tlp_atan_pkg.py

package cg_tlp_atan_pkg;

  localparam int AtanStages = 24;

  // round(2^32 * atan(2^-k) / (2 pi))
  localparam logic [31:0] Atan[AtanStages] = '{
      32'd536870912,
      32'd316933406,
      32'd167458907,
      32'd85004756,
      32'd42667331,
      32'd21354465,
      32'd10679838,
      32'd5340245,
      32'd2670163,
      32'd1335087,
      32'd667544,
      32'd333772,
      32'd166886,
      32'd83443,
      32'd41722,
      32'd20861,
      32'd10430,
      32'd5215,
      32'd2608,
      32'd1304,
      32'd652,
      32'd326,
      32'd163,
      32'd81
  };

endpackage
