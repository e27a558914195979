Cooma-LLC interface specification
=================================

Cooma-LLC is a 1 MiB write-back, write-allocate last-level cache slice that stores lines compressed. Both AXI ports see uncompressed 64-byte lines. This document gives what is visible at the ports and registers, which is what a testbench needs to check the slice. The slice runs on one clock (``clk``, 533 MHz) with one synchronous active-low reset (``rst_n``).

The remaining sections are being written and will follow this one.

Compression encodings
---------------------

A line is 64 bytes. Byte *j* of a line is the byte at offset *j* from the line address, and as a 512-bit vector it occupies bits [8j+7:8j]. A line is stored as a payload of *size* segments of 16 bytes, and payload bit *p* lies in segment p div 128. Payload bits beyond the encoding's last field are zero, up to the end of the last segment.

For a base-delta encoding BkDd the line is read as n = 64/k elements of k bytes, little-endian, so element *i* is bytes [k*i, k*i+k-1]. The base B is element 0. Each element is coded in d bytes:

- as an immediate (mask bit 0) when the element, read as a signed k-byte number, lies in [-2^(8d-1), 2^(8d-1)-1]; the code is the element's low 8d bits;
- otherwise as a delta from the base (mask bit 1) when the element minus B, taken modulo 2^(8k) and read as a signed k-byte number, lies in the same range; the code is the low 8d bits of that difference;
- otherwise the encoding does not apply to the line.

An element that fits as an immediate is always coded as an immediate, so every line has exactly one payload for each encoding that applies.

.. list-table:: Encodings
   :header-rows: 1

   * - Encoding
     - Applies when
     - Size (segments)
     - Header
     - Payload layout
   * - ZERO
     - every byte is zero
     - 0
     - none
     - none
   * - REP8
     - all eight 8-byte elements are equal
     - 1
     - none
     - [63:0] the element
   * - B8D1
     - n = 8, d = 1
     - 2
     - 0
     - see below
   * - B8D2
     - n = 8, d = 2
     - 2
     - 1
     - see below
   * - B4D1
     - n = 16, d = 1
     - 2
     - 2
     - see below
   * - B8D4
     - n = 8, d = 4
     - 3
     - 3
     - see below
   * - B4D2
     - n = 16, d = 2
     - 3
     - 4
     - see below
   * - B2D1
     - n = 32, d = 1
     - 3
     - 5
     - see below
   * - RAW
     - always
     - 4
     - none
     - [511:0] the line

A base-delta payload holds, from bit 0 upward:

- [2:0] the header;
- [3+n-1:3] the mask, bit 3+i for element i;
- [3+n+8k-1:3+n] the base B;
- [3+n+8k+8d*(i+1)-1:3+n+8k+8d*i] the code of element i.

.. list-table:: Field positions
   :header-rows: 1

   * - Encoding
     - Mask
     - Base
     - Codes
     - Last used bit
   * - B8D1
     - [10:3]
     - [74:11]
     - [138:75]
     - 138
   * - B8D2
     - [10:3]
     - [74:11]
     - [202:75]
     - 202
   * - B4D1
     - [18:3]
     - [50:19]
     - [178:51]
     - 178
   * - B8D4
     - [10:3]
     - [74:11]
     - [330:75]
     - 330
   * - B4D2
     - [18:3]
     - [50:19]
     - [306:51]
     - 306
   * - B2D1
     - [34:3]
     - [50:35]
     - [306:51]
     - 306

The compressor picks the first encoding in the order ZERO, REP8, B8D1, B8D2, B4D1, B8D4, B4D2, B2D1, RAW that applies to the line. The order is sorted by size, so this is the smallest encoding, and ties between encodings of one size go to the earlier one in the list. With compression disabled every line is stored RAW, zero lines included.

Decoding takes the size from the line entry. Size 0 gives a zero line, size 1 repeats payload bits [63:0] eight times and size 4 is the payload itself. For sizes 2 and 3 the header names the encoding, and element i is its sign-extended code when mask bit i is 0, or B plus the sign-extended code, modulo 2^(8k), when mask bit i is 1.

A line whose size is 4 belongs to the raw latency class, and every other line, zero lines included, to the compressed class.
