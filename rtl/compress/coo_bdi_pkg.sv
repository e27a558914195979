// Shape of the base-delta encodings, shared by the compressor and decompressor.
package coo_bdi_pkg;
  import coo_pkg::*;

  localparam int unsigned BDI_ENCS = 6;
  localparam logic [SIZE_W-1:0] SIZE_BDI_SHORT = 3'd2;  // B8D1, B8D2, B4D1
  localparam logic [SIZE_W-1:0] SIZE_BDI_LONG = 3'd3;  // B8D4, B4D2, B2D1
  localparam int unsigned WORD_W = 64;  // REP8 element
  localparam int unsigned MASK_LSB = $bits(bdi_enc_t);

  // SHAPE BY HEADER
  // Headers also give the priority order.
  localparam int unsigned BDI_ELEM_BYTES[BDI_ENCS] = '{8, 8, 4, 8, 4, 2};
  localparam int unsigned BDI_CODE_BYTES[BDI_ENCS] = '{1, 2, 1, 4, 2, 1};
  localparam logic [SIZE_W-1:0] BDI_SIZE[BDI_ENCS] = '{
      SIZE_BDI_SHORT,
      SIZE_BDI_SHORT,
      SIZE_BDI_SHORT,
      SIZE_BDI_LONG,
      SIZE_BDI_LONG,
      SIZE_BDI_LONG
  };

endpackage
