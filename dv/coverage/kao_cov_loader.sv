// Image checker cover points

`include "kao_assert.svh"

module kao_cov_loader
  import kao_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     finish_i,
    input logic     error_i,
    input cfg_err_e code_i
);

  // Cover every error code
  logic failed;
  assign failed = finish_i && error_i;

  `KAO_COVER(ImageErrLength, failed && code_i == CfgErrLength)
  `KAO_COVER(ImageErrMagic, failed && code_i == CfgErrMagic)
  `KAO_COVER(ImageErrParam, failed && code_i == CfgErrParam)
  `KAO_COVER(ImageErrSize, failed && code_i == CfgErrSize)
  `KAO_COVER(ImageErrColumn, failed && code_i == CfgErrColumn)
  `KAO_COVER(ImageErrShift, failed && code_i == CfgErrShift)
  `KAO_COVER(ImageErrDegree, failed && code_i == CfgErrDegree)
  `KAO_COVER(ImageErrConflict, failed && code_i == CfgErrConflict)
  `KAO_COVER(ImageErrDuplicate, failed && code_i == CfgErrDuplicate)
  `KAO_COVER(ImageErrPlacement, failed && code_i == CfgErrPlacement)
  `KAO_COVER(ImageErrEntries, failed && code_i == CfgErrEntries)
  `KAO_COVER(ImageErrCrc, failed && code_i == CfgErrCrc)
  `KAO_COVER(ImageErrBus, failed && code_i == CfgErrBus)
  `KAO_COVER(ImageErrPartner, failed && code_i == CfgErrPartner)
  `KAO_COVER(ImageErrPairing, failed && code_i == CfgErrPairing)
  `KAO_COVER(ImageErrGeometry, failed && code_i == CfgErrGeometry)

endmodule

bind kao_csr_loader kao_cov_loader u_cov (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .finish_i(finish_o),
    .error_i (finish_error_o),
    .code_i  (error_code_o)
);
