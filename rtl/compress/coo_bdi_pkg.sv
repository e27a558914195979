// Shape of the base-delta encodings, shared by the compressor and decompressor.
package coo_bdi_pkg;
  import coo_pkg::*;

  // Encodings are indexed by header, which is also their priority order.
  localparam int unsigned BDI_ENCS = 6;
  localparam logic [SIZE_W-1:0] SIZE_BDI_SHORT = 3'd2;  // B8D1, B8D2, B4D1
  localparam logic [SIZE_W-1:0] SIZE_BDI_LONG = 3'd3;  // B8D4, B4D2, B2D1
  localparam int unsigned WORD_W = 64;  // REP8 element
  localparam int unsigned MASK_LSB = $bits(bdi_enc_t);

  function automatic int unsigned bdi_elem_bytes(bdi_enc_t enc);
    case (enc)
      ENC_B8D1, ENC_B8D2, ENC_B8D4: return 8;
      ENC_B4D1, ENC_B4D2:           return 4;
      default:                      return 2;
    endcase
  endfunction

  function automatic int unsigned bdi_code_bytes(bdi_enc_t enc);
    case (enc)
      ENC_B8D2, ENC_B4D2: return 2;
      ENC_B8D4:           return 4;
      default:            return 1;
    endcase
  endfunction

  // Payload fields: header, delta mask, base, codes
  function automatic int unsigned bdi_elems(bdi_enc_t enc);
    return LINE_BYTES / bdi_elem_bytes(enc);
  endfunction

  function automatic int unsigned bdi_base_lsb(bdi_enc_t enc);
    return $bits(bdi_enc_t) + bdi_elems(enc);
  endfunction

  function automatic int unsigned bdi_code_lsb(bdi_enc_t enc);
    return bdi_base_lsb(enc) + 8 * bdi_elem_bytes(enc);
  endfunction

  function automatic logic [SIZE_W-1:0] bdi_size(bdi_enc_t enc);
    case (enc)
      ENC_B8D1, ENC_B8D2, ENC_B4D1: return SIZE_BDI_SHORT;
      default:                      return SIZE_BDI_LONG;
    endcase
  endfunction

endpackage
