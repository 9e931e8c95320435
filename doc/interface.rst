.. ============================================================================
.. interface.rst  Cupar-NPU interface specification
.. ============================================================================

##################################
Cupar-NPU Interface Specification
##################################

Cupar-NPU is an inference engine for decoder-only language models. It has one
clock, one synchronous active-low reset, an APB4 register slave, one 256-bit
AXI4 master for all system-memory traffic, two 32x32 matrix cores with FI32
accumulation, and a 512 KiB banked scratchpad (the gbuf). The host writes
64-byte commands into rings in system memory and announces them by writing the
ring's tail register. Everything that is visible at the ports and registers is
specified here. Where two requests can meet on one address or resource, the
outcome is given, or the order is stated to be free.

.. contents::
   :depth: 2

1 Parameters
============

The build parameters are fixed in the package ``cpr_pkg``. The top-level
parameters of ``cpr_npu`` document the build and must equal the package
values. The reduced build is selected with the define ``CPR_REDUCED`` and
exists so that place and route can run one small core.

.. table:: Build parameters

   ============  =======  =======  ===============================================
   Parameter     Default  Reduced  Meaning
   ============  =======  =======  ===============================================
   BLOCK         32       8        Array side and block length. A word is
                                   8 x BLOCK bits.
   NUM_CORES     2        1        Matrix cores
   NUM_BANKS     16       2        gbuf banks
   BANK_WORDS    1024     1024     Words per bank
   NUM_RINGS     2        2        Command rings
   AXI_ID_W      2        2        AXI ID width (four IDs)
   ============  =======  =======  ===============================================

The widths that follow from them are listed below for the default build.

.. table:: Derived widths (default build)

   ================  =====  ==========================================
   Name              Value  Meaning
   ================  =====  ==========================================
   WORD_W            256    gbuf word and AXI data width in bits
   GADDR_W           14     gbuf word address
   AXI_ADDR_W        40     system byte address
   NUM_TAGS          16     command tags in flight
   NUM_REGIONS       32     gbuf regions of 512 words (16 KiB)
   NUM_SYNC_IDS      16     sync identifiers, 8-bit counters
   ================  =====  ==========================================

2 Ports
=======

All ports are synchronous to ``i_clk``. Inputs are sampled and outputs change
at its rising edge. The port list of ``cpr_npu`` is given below.

.. table:: Top-level ports

   ==================  ===  =====  ===============================================
   Port                Dir  Width  Function
   ==================  ===  =====  ===============================================
   i_clk               in   1      Clock, 450 MHz
   i_rst_n             in   1      Synchronous reset, active low
   i_apb_psel          in   1      APB4 select
   i_apb_penable       in   1      APB4 enable
   i_apb_pwrite        in   1      APB4 write
   i_apb_paddr         in   12     APB4 byte address
   i_apb_pwdata        in   32     APB4 write data
   i_apb_pstrb         in   4      APB4 write strobes
   i_apb_pprot         in   3      APB4 protection (ignored)
   o_apb_pready        out  1      APB4 ready
   o_apb_prdata        out  32     APB4 read data
   o_apb_pslverr       out  1      APB4 error
   o_axi_aw*           out         AXI4 write address: id (2), addr (40),
                                   len (8), size (3), burst (2), lock (1),
                                   cache (4), prot (3), valid; i_axi_awready
   o_axi_w*            out         AXI4 write data: data (256), strb (32),
                                   last, valid; i_axi_wready
   i_axi_b*            in          AXI4 write response: id (2), resp (2),
                                   valid; o_axi_bready
   o_axi_ar*           out         AXI4 read address, as for write address;
                                   i_axi_arready
   i_axi_r*            in          AXI4 read data: id (2), data (256),
                                   resp (2), last, valid; o_axi_rready
   o_irq               out  1      Level interrupt
   o_sync_out_req      out  1      Outbound sync request
   o_sync_out_id       out  4      Outbound sync ID
   o_sync_out_peer     out  4      Outbound peer number
   i_sync_out_ack      in   1      Outbound sync acknowledge
   i_sync_in_req       in   1      Inbound sync request
   i_sync_in_id        in   4      Inbound sync ID
   o_sync_in_ack       out  1      Inbound sync acknowledge
   i_stop_req          in   1      Quiesce request
   o_idle_ack          out  1      Quiesce acknowledge
   ==================  ===  =====  ===============================================

The AXI master issues INCR bursts of full 32-byte beats (size 5), lock 0,
cache 4'b0011 and prot 3'b000. A sync transfer takes place in a cycle in which
request and acknowledge are both high.

3 Number Formats
================

3.1 Elements and Blocks
-----------------------

An MXINT8 block holds BLOCK signed 8-bit elements m and one signed 8-bit
exponent E. Element i has the value m x 2^E. Every element value from -128 to
127 is legal. An MXINT4 block holds BLOCK signed 4-bit elements and one signed
8-bit exponent, and its elements are sign-extended to eight bits wherever they
are used. Blocks run along the reduction axis of the operation that consumes
them. A block that the NPU produces from values that are all zero carries the
exponent -128. A block whose non-zero values all round to zero keeps the
exponent that requantization (3.3, 3.5) gives it. The floating-point block
formats MXFP8 and MXFP4 are defined in 3.4.

3.2 FI32
--------

An FI32 value is a 32-bit word with a signed 8-bit exponent E in bits 31:24
and a signed 24-bit fraction F in bits 23:0. Its value is F x 2^E. The
encodings below are fixed.

.. table:: FI32 special encodings

   ===============  ===========  ===========  ======================================
   Name             E            F            Use
   ===============  ===========  ===========  ======================================
   Zero             0            0            The only encoding of zero (word 0)
   Mask             127          -2^23        Reserved, minus infinity for MAX
   Largest          127          2^23 - 1     Positive saturation
   Most negative    127          -(2^23 - 1)  Negative saturation
   ===============  ===========  ===========  ======================================

A result is normalized. It is either zero, or F is non-zero and bits 23 and 22
of F differ, or E is -128 (the smallest exponent, where a fraction of any size
is kept). F = -2^23 is a normal fraction for every E below 127.

**Rounding.** Every operation computes its exact result first and rounds it
once. To round an exact value v to FI32, choose the exponent E as the smallest
value of at least -128 for which round(v / 2^E) fits in 24 signed bits, where
round() is round to nearest with ties to even. F x 2^E is that rounded value,
written with the smallest exponent at which it is an exact 24-bit fraction.
This differs from the quotient only when a negative quotient rounds up to
-2^22, which is written as F = -2^23 at E - 1. If F is zero the result is the
zero encoding. If after rounding the value lies
outside plus or minus (2^23 - 1) x 2^127 the result saturates symmetrically to
Largest or Most negative. The mask code is therefore never produced by
rounding or saturation.

**Add.** The sum of two FI32 values is the exact sum rounded as above. A
difference of exponents beyond 24 bits is covered by the same rule: the larger
operand is returned unless the smaller one changes its rounding. If either
operand is the mask code, the result is the mask code.

**Multiply.** The product of two FI32 values is the exact product rounded as
above. If either operand is the mask code, the result is the mask code, even
when the other operand is zero.

**Accumulate.** A TMATMUL block product is the exact integer dot product S of
two blocks as the array takes them (at most 21 signed bits), with the sum
Ea + Eb of their operand exponents (3.6). The accumulator replaces its
running FI32 value v by the rounding of the exact value v + S x 2^(Ea + Eb).
The rounding applies its saturation and its smallest exponent whatever the
exponent of the product, so a product below or above the FI32 range needs no
rule of its own. The first K step of a tile adds to zero, so it is the
rounding of S x 2^(Ea + Eb) alone. A running value equal to the mask code
stays the mask code.

3.3 Conversions
---------------

**MXINT8 to FI32.** Element m with block exponent E converts to the FI32
rounding of m x 2^E, which is exact. When the command marks the input as a
masked tensor, an element of -128 converts to the mask code instead.

**FI32 to MXINT8 (requantization).** A block of BLOCK FI32 values is
requantized as follows.

1. Emax is the largest exponent E among the values that are neither zero nor
   the mask code. If there is none, the block exponent is -128 and every
   element is 0, except that masked values are written as -128.
2. The block exponent is Eb = min(Emax + 16, 127).
3. Each value F x 2^E that is not masked becomes the element
   m = round(F x 2^(E - Eb)), rounded to nearest even and saturated to the
   range -128 to 127. When the command marks the output as a masked tensor
   the range is -127 to 127, so that -128 is left for the mask.
4. A masked value is written as -128.

The requantized block of a tile row is the row word. Its exponent goes into
the tile's exponent word.

3.4 Floating-Point Blocks
-------------------------

An MXFP8 block holds BLOCK E4M3 elements and an MXFP4 block holds BLOCK E2M1
elements, each block with one signed 8-bit exponent X. Element e has the value
e x 2^X. X is stored as the exponent of an MXINT block, in the tile's
exponent word, and an MXFP8 or MXFP4 tile has the layout of the MXINT8 or
MXINT4 tile (4.1). The element codes are those of the OCP Microscaling (MX)
formats, except that the chip has no infinity or NaN. The block exponent is
the signed byte of the MXINT formats, not an E8M0 scale.

An E4M3 element is a byte with the sign s in bit 7, an exponent field e in
bits 6:3 and a mantissa field f in bits 2:0. A code with e from 1 to 15 is
normal and has the value (-1)^s x (1 + f / 8) x 2^(e - 7). A code with e = 0
is subnormal and has the value (-1)^s x f x 2^-9. Every element value is
therefore a multiple of 2^-9. Of the two codes that the OCP formats reserve
for NaN, 0x7F reads as +448, and 0xFF is the mask code of MXFP8, the
counterpart of -128 in MXINT8. 0xFF reads as the FI32 mask code where the
command marks the input as masked, and as -448 elsewhere. The special and
edge codes are listed below.

.. table:: E4M3 special and edge codes

   ======  =========  =============  ===========================================
   Code    s, e, f    Value          Use
   ======  =========  =============  ===========================================
   0x00    0, 0, 0    0              Zero, the only zero a conversion writes
   0x80    1, 0, 0    0              Negative zero, read as zero
   0x01    0, 0, 1    2^-9           Smallest subnormal
   0x07    0, 0, 7    7 x 2^-9       Largest subnormal
   0x08    0, 1, 0    2^-6           Smallest normal
   0x38    0, 7, 0    1              One
   0x7E    0, 15, 6   448            Largest value
   0x7F    0, 15, 7   448            Read as 0x7E, never written by a conversion
   0xFE    1, 15, 6   -448           Most negative value
   0xFF    1, 15, 7   Mask or -448   Mask code
   ======  =========  =============  ===========================================

An E2M1 element is a nibble with the sign in bit 3, an exponent field e in
bits 2:1 and a mantissa bit f in bit 0. Its magnitude is
(1 + f / 2) x 2^(e - 1) for e of 1 or more and f / 2 for e = 0. MXFP4 has no
mask code. Every code is listed below with twice its magnitude, the integer
with which it enters the array (3.6).

.. table:: E2M1 codes

   =============  =============  =========  ===================
   Positive code  Negative code  Magnitude  Twice the magnitude
   =============  =============  =========  ===================
   0x0            0x8            0          0
   0x1            0x9            0.5        1
   0x2            0xA            1          2
   0x3            0xB            1.5        3
   0x4            0xC            2          4
   0x5            0xD            3          6
   0x6            0xE            4          8
   0x7            0xF            6          12
   =============  =============  =========  ===================

The code 0x8 is negative zero and reads as zero.

The binade of a non-zero value v is the integer k for which
2^k <= abs(v) < 2^(k + 1), and abs(v) / 2^k is its significand. A normal
E4M3 code has the binade e - 7. A subnormal code has the binade -9 for
f = 1, -8 for f of 2 or 3 and -7 for f from 4 to 7. A non-zero FI32 value
F x 2^E has the binade E + n - 1, where n is the bit length of abs(F).

Copies, zero fill and DMA transfers move words and exponent bytes as they
are, so they carry every element code unchanged, 0x7F and 0x80 included.
Because a floating-point tensor takes the words of the integer tensor of the
same width, every rate given in this specification for MXINT8 or MXINT4
holds for MXFP8 or MXFP4, and MXFP8 output is written at the rate of MXINT8
output. MXFP4 tensors are prepared by the host and never written by a
conversion.

3.5 Floating-Point Conversions
------------------------------

**MXFP8 to FI32.** An element converts to the FI32 rounding (3.2) of its
value times 2^X, or to the mask code where it is the mask code of a masked
input. The conversion is exact for X of -119 or more. At a smaller X the
rounding can take effect, because the finest FI32 step is 2^-128, and a
magnitude of 2^-129 or less becomes zero. MXFP4 is read only as a TMATMUL
operand (3.6) and is not converted to FI32.

**E4M3 grid.** The E4M3 grid of an exponent X holds zero and every value
g x 2^X for which abs(g) is a multiple of 2^-9 below 2^-6, or a multiple of
2^(k - 3) in a binade k of -6 or more. A value a x 2^X is rounded onto the
grid by rounding a to the nearest multiple of the step of its binade (2^-9
below 2^-6), with ties to the even multiple. The result may be the lowest
value of the next binade.

**FI32 to MXFP8 (requantization).** A block of BLOCK FI32 values is
requantized as follows.

1. Among the values that are neither zero nor the mask code, let b be the
   binade of the largest magnitude and s its significand. If there is no
   such value, X is -128 and every element is 0x00, except that masked
   values are written as 0xFF.
2. X is b - 8 when s is at most 1.8125 and b - 7 when s is larger, limited
   to the range -128 to 127. Before the limit, this is the smallest X at
   which the largest magnitude rounds to at most 448 x 2^X, so a
   maximum whose significand rounds above 1.75 at the top binade takes the
   next X.
3. Each value that is not the mask code is rounded once onto the E4M3 grid
   of X, and a result above 448 x 2^X in magnitude becomes plus or minus
   448 x 2^X. A result of zero is written as 0x00. Otherwise the sign goes
   into bit 7, a magnitude g x 2^X with g below 2^-6 is written with e = 0
   and f = g x 2^9, and one in binade k of -6 or more with e = k + 7 and
   f = g / 2^(k - 3) - 8.
4. A mask code is written as 0xFF, whether or not the command marks the
   output as masked.

Only a block whose X is limited to 127 can saturate, and it writes 0x7E or
0xFE for a value that rounds above 448 x 2^127. A block whose X is raised to
-128 loses nothing to the limit, because every non-zero FI32 value is at
least 2^-128 and so rounds to at least 1 on the grid of -128.
A value that rounds to zero, of either sign, is written as 0x00, so no
conversion writes 0x7F or 0x80, and 0xFF only for a mask code. The table
below gives X and the code of the largest value for block maxima of four
significands at binade b.

.. table:: MXFP8 requantization of a block maximum

   ==============  ======  ==========  ===========================  ======
   Maximum         X       Max / 2^X   Rounded on the grid          Code
   ==============  ======  ==========  ===========================  ======
   1.75 x 2^b      b - 8   448         448 (exact)                  0x7E
   1.8125 x 2^b    b - 8   464         448 (tie, even mantissa)     0x7E
   1.9 x 2^b       b - 7   243.2       240, step 16                 0x77
   1.99 x 2^b      b - 7   254.72      256, next binade             0x78
   ==============  ======  ==========  ===========================  ======

3.6 Floating-Point Operands of the Array
----------------------------------------

The MAC array multiplies integer blocks. A block enters it as BLOCK signed
integers n_i with an exponent adjustment A, and stands for the values
n_i x 2^(X + A). X + A is the operand exponent of the block. An MXINT8 or
MXINT4 block enters as stored, with A = 0. The stored exponent X is not
changed. The sum and the sum of squares of REDUCE (5.8) work on the same
integer blocks, so a row sum matches what a TMATMUL reads.

**MXFP4.** n_i is twice the element, from the last column of the E2M1 table
(3.4) with the element's sign, and A is -1. The conversion is exact.

**MXFP8.** kmax is the largest binade among the elements that are neither
zero nor masked. Each element value v is rounded to the nearest multiple of
2^(kmax - 6), ties to even, and n_i is that multiple divided by
2^(kmax - 6). A is kmax - 6, from -15 to 2. A block with no such element
enters with every n_i zero and A = 0. A masked element is left out of kmax
and, as a masked MXINT8 element is, out of the REDUCE sums. A TMATMUL
operand is never a masked input, so 0xFF enters the array as -448.

The largest element has four significant bits in binade kmax, so it is
exact, and its n_i has a magnitude from 64 to 120 (120 for a significand of
1.875, 112 for 448). No other element rounds beyond it, so every n_i lies
from -120 to 120. Every element of binade kmax - 3 or more is exact, and so
is every element of a block with kmax of -3 or less, whose values are all
multiples of 2^-9. Any other element is rounded with an error of at most
half a step, 2^(kmax - 7) x 2^X. For example, the block [448, 0.5, 0, ...]
at X = 0 has kmax = 8 and a step of 4, so 0.5 enters as 0, and its product
with [0, 448, 0, ...] is 0 where the stored blocks give 224.

The operand exponent is a 9-bit signed value from -143 to 129. The exponent
of a block product, the sum of two operand exponents, and twice the operand
exponent in a sum of squares are 10-bit signed values from -286 to 258.

3.7 Floating-Point Decoder Layer
--------------------------------

The decoder layer that the reference model and the testbench run has an
integer and a floating-point configuration. The integer configuration holds
the weights in MXINT4 and every other block tensor in MXINT8. The
floating-point configuration holds the weights in MXFP4 and the activations,
the attention scores and the KV cache in MXFP8. Its softmax probabilities
stay MXINT8, because the array takes an MXFP8 block no finer than the MXINT8
grid of its largest element (3.6), and MXINT8 keeps seven bits for the
largest probabilities where E4M3 keeps four. The rotary cos and sin tables
stay MXINT8 in both (5.6.1). Each configuration must match the reference
model bit for bit and reach a cosine similarity of 0.999 against float64
(make layer-cosine).

The residual stream is the layer input, the sum after the output projection
and the layer output. With it in MXFP8 the floating-point configuration
misses the target in the model, so it keeps the residual stream in MXINT8.
The table below gives the cosine similarity of the model's layer output
against float64 for the 128-token prompt and the decode step at position
127. Against onnxruntime in float32 every figure is the same to six places.

.. table:: Cosine similarity of the decoder layer in the model

   ===============================  ========  ===========  ===============================
   Configuration                    Prompt    Decode step  Make target
   ===============================  ========  ===========  ===============================
   Integer                          0.999848  0.999883     make layer-cosine
   Floating point, MXINT8 residual  0.999285  0.999503     make layer-cosine
   Floating point, MXFP8 residual   0.998437  0.998649     make layer-cosine
                                                           LAYER_CONFIGS=fp-fp8-residual
   ===============================  ========  ===========  ===============================

4 Tensors and Tiles
===================

4.1 Tile Layout
---------------

Tensors are stored in tiles, in the gbuf and in system memory alike, with the
same words in the same order. A tile holds up to BLOCK rows of one block each.
The table below gives the word layout of each tile type.

.. table:: Tile layouts

   ==========  =====================  ============================================
   Type        Words                  Layout
   ==========  =====================  ============================================
   MXINT8,     1 + R                  Word 0 holds the row exponents, byte r for
   MXFP8                              row r. Word 1 + r holds row r, element i
                                      in byte i.
   MXINT4,     1 + ceil(R / 2)        Word 0 as above. Word 1 + j holds row 2j
   MXFP4                              in its low half and row 2j + 1 in its
                                      high half, element i in nibble i.
   FI32        4 x R                  Row r takes words 4r to 4r + 3. Value i
                                      of the row is in lane i mod (BLOCK / 4)
                                      of word 4r + i / (BLOCK / 4), lane l
                                      being bits 32l + 31 down to 32l.
   ==========  =====================  ============================================

R is the number of valid rows of the tile. Rows and elements that are missing
from a partial tile read as zero. Missing rows are never written, and missing
elements of a row that is written are written as zero. The exponent byte of
a missing row is written as -128 (0x80) when the NPU writes an exponent word.
In the reduced build a FI32 row still takes four words of 64 bits.

4.2 Tile Pitches
----------------

Every tensor operand of a command carries its base word address and two tile
pitches in words: pitch_k between successive tiles along the block axis and
pitch_g between successive groups of BLOCK rows. Tile (g, k) of a tensor
starts at base + g x pitch_g + k x pitch_k. A pitch that is used (more than
one tile along its axis) must be at least the size of the largest tile it
holds. A tensor that grows in place, such as a KV cache, uses full-size
pitches (33 words for an 8-bit format and 17 for a 4-bit format at
BLOCK = 32).

An FI32 vector holds one value per index, value i in lane i mod (BLOCK / 4)
of word base + i / (BLOCK / 4).

5 Commands
==========

5.1 Common Rules
----------------

A command is 64 bytes, sixteen little-endian dwords. Byte 0 is bits 7:0 and
dword d is bits 32d + 31 to 32d. Byte 0 holds the opcode. Every field not
listed for a class is reserved and must be zero. A field outside its stated
range, a non-zero reserved field, or an unknown opcode makes the command
malformed. A malformed command aborts its job (section 7). Engines that are
not built yet reject their commands as unsupported, which also aborts the
job. The opcodes are listed below.

.. table:: Opcodes

   ======  =========  =============  ===========================================
   Code    Class      Engine         Built
   ======  =========  =============  ===========================================
   0x00    (invalid)  none           Always malformed
   0x01    JOB        command        yes
   0x02    DMA        DMA            yes
   0x03    TMATMUL    core           yes, all inits, segments and functions
   0x04    POST       core (PPA)     yes, with functions and table load
   0x05    REDUCE     core (RED)     yes
   0x06    TMU        tensor unit    yes
   0x07    SYNC       command        yes
   0x08    FENCE      command        yes
   ======  =========  =============  ===========================================

Word addresses in commands are 16-bit fields. An address or any word that a
command touches at or beyond the gbuf size (16,384 words) makes the command
malformed.

5.2 JOB
-------

A job is a JOB command followed by the rest of its commands. The job's length
counts every command of the job, the JOB included. A JOB of length 0 is
malformed, and its job is the JOB alone.

.. table:: JOB fields

   ===========  ==========  ============================================
   Field        Bits        Meaning
   ===========  ==========  ============================================
   opcode       dw0[7:0]    0x01
   irq          dw0[8]      Raise the job-done interrupt of the ring
   length       dw1[15:0]   Commands in the job, 1 to 65,535
   ===========  ==========  ============================================

5.3 FENCE
---------

FENCE waits until every earlier command of its job has completed. With irq
set it then raises the fence interrupt.

.. table:: FENCE fields

   ===========  ==========  ============================================
   Field        Bits        Meaning
   ===========  ==========  ============================================
   opcode       dw0[7:0]    0x08
   irq          dw0[8]      Raise the fence interrupt when passed
   ===========  ==========  ============================================

5.4 SYNC
--------

SIGNAL waits for every earlier command of its job to complete and then
places (sync_id, peer) in the outbound queue. WAIT holds issue until the
counter of its sync ID is non-zero, then decrements it. Neither takes a tag,
and neither touches the gbuf or system memory.

The outbound queue holds four signals and is not part of any job. A SIGNAL
that finds it full waits at issue, and the commands behind it wait too. The
oldest signal is offered on ``o_sync_out_req`` with its ID on
``o_sync_out_id`` and the peer number on ``o_sync_out_peer``, and leaves in a
cycle in which ``i_sync_out_ack`` is high. A request and its ID and peer stay
unchanged until then. A job may end while its signals are still queued, and
the queue keeps them across an abort.

The inbound port counts signals. ``o_sync_in_ack`` is high whenever the NPU
is out of reset and no overflow waits for the error log, so it does not
depend on ``i_sync_in_req``. A transfer increments the counter of
``i_sync_in_id``. Each of the 16 counters is eight bits wide. A transfer to a
counter at 255 leaves it at 255 and logs error cause 7 with ring and command
index zero, without an abort. While that entry waits for the error log the
acknowledge is low, so no second overflow is missed. A correct program never
overflows a counter.

WAIT reads the registered counter, so a signal that arrives in one cycle
satisfies a WAIT from the next. When a signal and a WAIT meet on one counter
in one cycle, the counter keeps its value. A host write to a counter
(section 8) replaces its value. The write takes effect at the edge that
completes the access (PREADY high). A signal transferred at that edge is
added to the written value, and one at an earlier edge is overwritten. A
WAIT does not pass in the cycle its counter is written.

WAIT holds the issue of its whole ring, and rings are served round robin at
job boundaries. Two clients whose jobs wait on each other across two NPUs can
therefore deadlock when the NPUs start their jobs in different orders. Every
job that contains a WAIT, and every job that signals a WAIT of a peer, must
run on one designated ring of each NPU, and the host posts these jobs in the
same order on every peer. A job that only signals is otherwise started
behind a waiting job of its own NPU, whose signal may come from the job that
the signal is for. Other rings carry only jobs without SYNC.

A peer NPU that is reset while signals are in flight loses its counters and
its outbound queue. The NPU sees only a peer that drives neither request nor
acknowledge for a time, and it keeps its own state. An outbound request that
waits for its acknowledge when the peer enters reset stays high with its ID
and peer number, and the restarted peer takes it and the rest of the queue
into its zeroed counters. The NPU acknowledges an inbound request in the
cycle that it is presented, so each of the peer's signals has either been
counted before the reset or is lost with the peer's queue. A request that the
peer's reset removes before a transfer is not counted. The table below gives
what each side holds after the peer's reset.

.. table:: Sync state after a peer reset

   ==========================================  =====================================
   State before the peer's reset               After it
   ==========================================  =====================================
   NPU request waiting for its acknowledge     Held, taken by the restarted peer
   NPU outbound queue                          Kept, sent to the restarted peer
   NPU counters                                Kept, exactly the signals transferred
   Signals taken by the peer, not yet waited   Lost with the peer's counters
   Signals queued in the peer, not yet sent    Lost with the peer's queue
   ==========================================  =====================================

Neither side can tell which signals were lost, so a WAIT on either side may
never pass, and signals that the NPU sends after the reset belong to the old
program. The host recovers in the order below.

#. Hold the restarted peer's jobs that contain SIGNAL or WAIT.
#. Abort the NPU's job that waits on the peer, if one runs (section 7).
#. Wait until STATUS bit 2 reads 0 and bit 3 reads 1, so that the job has
   ended and the outbound queue has drained into the peer.
#. Zero the counters of both NPUs.
#. Post the synchronized jobs again on both NPUs, in the same order.

.. table:: SYNC fields

   ===========  ==========  ============================================
   Field        Bits        Meaning
   ===========  ==========  ============================================
   opcode       dw0[7:0]    0x07
   wait         dw0[8]      0 SIGNAL, 1 WAIT
   sync_id      dw1[3:0]    Sync ID
   peer         dw1[11:8]   Peer number for SIGNAL, zero for WAIT
   ===========  ==========  ============================================

5.5 DMA
-------

A DMA command moves count2 x count1 rows of row_bytes bytes each. Row
(j2, j1), with j1 the inner index, lies at system byte address
sys_addr + j2 x sys_stride2 + j1 x sys_stride1 (modulo 2^40) and at gbuf word
gbuf_addr + j2 x gbuf_stride2 + j1 x gbuf_stride1. A word holds BLOCK bytes.
Byte b of a row sits in gbuf word b / BLOCK of the row, byte lane b mod BLOCK.
A load writes ceil(row_bytes / BLOCK) words per row and fills the bytes of the
last word beyond the row with zero. A store writes exactly the row's bytes,
with strobes. Where rows of one load overlap in the gbuf, the order of their
writes is free.

.. table:: DMA fields

   =============  ===========  =============================================
   Field          Bits         Meaning
   =============  ===========  =============================================
   opcode         dw0[7:0]     0x02
   store          dw0[8]       0 load (memory to gbuf), 1 store
   sys_addr       dw2[7:0],    40-bit byte address, any alignment
                  dw1[31:0]
   gbuf_addr      dw3[15:0]    Word address of the first row
   row_bytes      dw4[15:0]    1 to 65,535
   count1         dw5[15:0]    Rows in the inner dimension, at least 1
   count2         dw5[31:16]   Repeats of the inner dimension, at least 1
   sys_stride1    dw6          Bytes between inner rows, unsigned
   sys_stride2    dw7          Bytes between outer repeats, unsigned
   gbuf_stride1   dw8[15:0]    Words between inner rows
   gbuf_stride2   dw8[31:16]   Words between outer repeats
   =============  ===========  =============================================

A DMA command is malformed if the last gbuf word of its last row lies at or
beyond the gbuf size, computed without wrap. Bursts are INCR, at most 16
beats, never cross a 4 KB boundary, and all bursts of one row use one AXI ID.
Successive rows rotate through the four IDs.

5.6 TMATMUL
-----------

TMATMUL computes OUT = IN0 x IN1^T for IN0 of M rows and IN1 of N rows, both
of K blocks. The stationary operand is held in the array one tile of BLOCK
rows by one block at a time. The other operand streams through. The output
tile is indexed [streamed row][stationary row], so output blocks run along the
stationary operand's rows. Output tile (i, j), for streamed row group i and
stationary row group j, is at out_base + i x out_pitch_g + j x out_pitch_k.
With IN1 stationary the output is OUT blocked along N. With IN0 stationary it
is OUT^T blocked along M.

The tiles are run with the streamed operand's row groups outermost, the
stationary operand's row groups in the middle and K blocks innermost. The
accumulator starts as zero, as the causal mask or as a partial sum (init,
below), and the first K block is added to it. A batched TMATMUL
has up to three N segments that share IN0, M, K, the formats and all pitches.
Each segment has its own N, IN1 base, output base, stationary choice and
rotary enable, and runs in segment order. The fields are listed below.

.. table:: TMATMUL fields

   ===============  ===========  =============================================
   Field            Bits         Meaning
   ===============  ===========  =============================================
   opcode           dw0[7:0]     0x03
   core             dw0[8]       Core, below NUM_CORES
   nseg_m1          dw0[10:9]    Segments minus one, 0 to 2
   init             dw0[12:11]   0 zero, 1 causal mask, 2 partial sum
   in0_fmt          dw0[13]      IN0 element width, 0 eight bits, 1 four bits
   in1_fmt          dw0[14]      IN1 element width, as in0_fmt
   out_fmt          dw0[16:15]   0 MXINT8, 1 FI32, 2 none, 3 MXFP8
   out_masked       dw0[17]      Requantize as a masked tensor (3.3, 3.5)
   in0_fp           dw0[18]      IN0 elements, 0 integer, 1 floating point
   in1_fp           dw0[19]      IN1 elements, as in0_fp
   m                dw1[12:0]    M, 1 to 4,096
   func             dw1[15:13]   Function, 0 none, 1 exp, 2 reciprocal,
                                 3 inverse square root, 4 SiLU
   k                dw1[23:16]   K in blocks, 1 to 128
   bias_mode        dw1[25:24]   0 off, 1 vector along N, 2 vector along M,
                                 3 immediate
   bias_negate      dw1[26]      Subtract the bias
   scale_mode       dw1[28:27]   Coded as bias_mode
   combine          dw1[30:29]   0 none, 1 multiply, 2 add
   comb_fp8         dw1[31]      Combine tensor is MXFP8 (else MXINT8)
   in0_base         dw2[15:0]    IN0 base word
   in0_pitch_k      dw2[31:16]
   in0_pitch_g      dw3[15:0]
   in1_pitch_k      dw3[31:16]   Shared by all segments
   in1_pitch_g      dw4[15:0]
   out_pitch_k      dw4[31:16]   Shared by all segments
   out_pitch_g      dw5[15:0]
   init_base        dw5[31:16]   Partial-sum FI32 tensor base
   init_a           dw6[15:0]    Partial-sum pitch_k, query position, or
                                 rotary position of the first row
   init_b           dw6[31:16]   Partial-sum pitch_g, key position, or
                                 rotary cos and sin pitch_g
   seg s: n         dw(7+2s)     N of the segment, 1 to 4,096, bits 12:0
   seg s: in0_stat  dw(7+2s)     Bit 13, 1 when IN0 is stationary
   seg s: rotary    dw(7+2s)     Bit 14, rotary enable
   seg s: in1_base  dw(7+2s)     Bits 31:16
   seg s: out_base  dw(8+2s)     Bits 15:0
   bias_arg         dw13         Bias vector base (bits 15:0) or FI32
                                 immediate. In modes 1 and 2, bits 31:16
                                 are reserved
   scale_arg        dw14         Rescale vector base or FI32 immediate, as
                                 bias_arg
   aux_a            dw15[15:0]   Rotary cos base or combine tensor base
   aux_b            dw15[31:16]  Rotary sin base
   ===============  ===========  =============================================

The pairs (in0_fp, in0_fmt) and (in1_fp, in1_fmt) select the format of each
operand: MXINT8 (0, 0), MXINT4 (0, 1), MXFP8 (1, 0) or MXFP4 (1, 1). Every
pair is legal for either operand, and the two operands are chosen
independently. The fields of unused segments must be zero. Only the operands
that a command uses are checked: the output when out_fmt is not none, the
partial sum when init is 2 (FI32 tiles on the output's grid, init_a its
pitch_k and init_b its pitch_g), and a bias or rescale vector when its mode
selects one. The output pitch_k is used when there is more than one stationary
row group and must hold a tile of min(streamed rows, BLOCK) rows. The output
pitch_g is used when there is more than one streamed row group and must hold a
full tile. A command that is both malformed and unsupported is reported as
malformed. A WAIT with a non-zero peer is malformed. A vector along N is indexed by the output's N coordinate, counted
across the segments in order, and a vector along M by its M coordinate. The
hardware picks lane or row indexing from each segment's stationary choice.
Rotary and combine may not both be enabled. An output that meets an input
tensor, the partial sum, a vector or the combine tensor of its own command
gives results that are not specified.

**Causal init** (init 1). Output element (m, n), for row m of IN0 and row n of
the segment's IN1, starts as the mask code where the key position init_b + n
is above the query position init_a + m, and as zero elsewhere. The rule is the
same whichever operand is stationary. A row whose every key is masked stays
the mask code through the accumulation (3.2) and through every post-processing
stage, requantizes to -128 in a masked MXINT8 output and to 0xFF in an MXFP8
output, is the mask code in an FI32 output, and gives -- as the later stages
of a softmax -- a row maximum equal to the mask code, an exponential of
exactly zero and a row sum of zero.

**Partial-sum init** (init 2). Output tile (i, j) starts as the FI32 tile at
init_base + i x init_b + j x init_a, on the output's grid and orientation,
with the FI32 tile layout (4.1). Its values must be normalized (3.2), or
the mask code, which stays the mask code. The first K block is added to it
by the add rule.

The partial sum of a tile is read on the core's PPA read port, one word a
cycle when no post-processing operand takes the port, while the tile before
it computes. Its rows are written into the accumulator buffer behind the
drain of that buffer, and a row that is not written yet when the tile's
first K step reaches it is passed straight to the accumulator lanes. The
reads of a tile follow those of the tile before it without a gap, so the
4 x 32 words of a full tile fit in the 32 x K cycles of the tile before it.
At K = 4 the preload takes every cycle of the port, so each gbuf bank
conflict with the operand fetch costs the array a cycle. On the top level a
TMATMUL with the partial-sum init therefore runs at the streamed-row rate of
one without from K = 5 on, where it adds only the preload of its first tile
(make perf-rows). At K = 4 and M = 256 it reaches 0.73 to 0.83 streamed rows
per busy cycle of the array for N of 32 to 256, against 0.91 to 0.99
without the init (make perf-rows, cases rows_k4_*). The core testbench,
whose gbuf grants every read at once, gives the full rate from K = 4 on
(make test-unit-core, cases core_preload_k4 and core_preload_rate).

The checks below make a TMATMUL malformed: a field out of range, a core not
present, a reserved code (init 3, function above 4, combine 3), comb_fp8 set
with combine 0, a pitch below the tile size it holds, any tile of an operand,
the output, the partial sum, a vector or a post-processing tensor reaching
beyond the gbuf, init 1 or 2 with more than one segment, rotary on a segment
with IN0 stationary or with init other than 0, and rotary together with
combine. Every TMATMUL feature is built for every operand and output
format, so no well-formed TMATMUL is unsupported.

5.6.1 Post-Processing Stages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every value of a TMATMUL output tile, or of a POST input tensor, passes the
stages below in this order. Each stage is enabled by the command and is
computed exactly and rounded once by the rules of 3.2. The mask code passes
every stage unchanged and requantizes to -128 in MXINT8 and to 0xFF in
MXFP8.

1. **Input.** The accumulator value, or for POST the gbuf tensor converted
   to FI32 (3.3 or 3.5, with the masked decode of -128 or 0xFF when
   in_masked is set).
2. **Bias.** v + b, or v - b when bias_negate is set (the negation of b is
   exact; the negated mask code is the mask code).
3. **Rescale.** v x s.
4. **Rotary.** On each pair of output columns (2i, 2i + 1) of a row, with
   values x and y: x' = x c - y s and y' = x s + y c, each rounded once,
   where c and s are the cos and sin elements at column 2i (the elements at
   odd columns are not used). If x or y is the mask code, both pass
   unchanged. With an odd N the value of the last column is not specified.
5. **Function.** exp, reciprocal, inverse square root or SiLU through the
   table engine (cpr_lut).
6. **Combine.** v x t (multiply, for gating) or v + t (add, for a residual),
   where t is the element of the combine tensor at the same output
   position, converted to FI32 (3.3 or 3.5, not masked).
7. **Output.** Requantization to MXINT8 (3.3, masked when out_masked is
   set) or to MXFP8 (3.5), the FI32 value, or nothing.

**Operands.** b and s come from bias_arg and scale_arg by their mode: an
FI32 immediate (mode 3), or an FI32 vector (4.2) at bits 15:0 of the field,
indexed by the output's N coordinate (mode 1) or its M coordinate (mode 2).
For a TMATMUL, N counts across the segments in order, so segment s's column
n has index n plus the N of the segments before it. For POST, a tensor of
rows x blocks, the N coordinate of element i of block k is k x BLOCK + i and
the M coordinate is the row.

The combine tensor is an MXINT8 tensor, or an MXFP8 tensor with comb_fp8, at
aux_a with the output's tile grid, orientation and pitches (out_pitch_k,
out_pitch_g), so tile (i, j) of it is at aux_a + i x out_pitch_g + j x
out_pitch_k. Every segment reads its tile (i, j) from the same tensor at
aux_a.

The cos and sin tensors of rotary are MXINT8 tensors at aux_a and aux_b
with one row per token position and the segment's N columns, stored as full
tiles: tile (g, k) at base + g x init_b + k x (BLOCK + 1), so init_b is
their pitch_g. Output row m of the command uses row init_a + m, so init_a is
the position of the command's first token. Rotary is allowed only with IN1
stationary, where the output is blocked along N, and with init 0.

**Rates.** The PPA takes 16 values a cycle through bias, rescale, combine
and MXINT8 output, and eight a cycle with a function, with rotary or with
FI32 output.

**Function stage.** The table engine (5.10) has one group of eight lanes and
is shared by the PPAs of both cores. A PPA that alone has function values
takes all eight lanes, eight values a cycle, so a beat of 16 values passes
the engine in two cycles. While both have function values, they take turns
of two cycles at the engine, and each takes four values a cycle. A PPA that
was running alone falls to four once the lookups it took alone have reached
the engine, and the other PPA starts after them. No value is lost or
reordered. A POST with a function measures 8.00 values a cycle alone and
4.00 on each core when both run one (make test-unit-func, cases
func_rate_one and func_rate_two). With FI32 output a POST with a function
measures 8.00 values a cycle (func_rate_fi32), and a TMATMUL with a
function and MXINT8 output 8.00 (func_rate_mx8). In the reduced build a
beat holds eight values, and the engine takes one beat a cycle, eight values
a cycle. The engine testbench checks eight values every busy cycle in both
builds (make test-unit-lut, make test-unit-reduced-lut).

A command without a function does not pass the stage, adds no latency and
keeps its rate. With a function, every value takes LUT_LAT + 1 cycles more
through the PPA (10 cycles, from the engine's 9), the second cycle for the
upper half of the beat, and LUT_LAT in the reduced build. The stage sits
ahead of combine when rotary is off, and behind rotary when it is on. A PPA
changes between these two places, or to and from a command without a
function, only when its pipeline is empty. Since the PPA takes a function
beat at most every other cycle, the engine sees one function at a time. In
the reduced build the PPA leaves one cycle free where the function changes
between two commands.

The vector words, combine rows and cos and sin rows come through the core's
single PPA read port at one word a cycle, one tile ahead of the values that
use them. The table below gives the reads of a full tile (BLOCK = 32) against
the cycles the tile takes at the rates above. Vector slices count five words,
since a slice that starts inside a word takes one word more. The partial-sum
preload of the ACC shares the same port.

.. table:: PPA reads of a full tile

   ==========================================  =====  ======  ==================
   Command                                     Reads  Cycles  Values a cycle
   ==========================================  =====  ======  ==================
   TMATMUL, bias, rescale, combine             43     64      16
   TMATMUL, bias, rescale, rotary              78     128     8
   POST MXINT8 input, bias, rescale            43     64      16
   POST MXINT8 input, bias, rescale, combine   76     64      13.5 (read-bound)
   POST FI32 input, bias, rescale              138    64      7.4 (read-bound)
   ==========================================  =====  ======  ==================

A TMATMUL therefore keeps the rates above with every stage it can enable.
A POST with combine, or with FI32 input, is limited by the read port.

5.7 POST
--------

POST runs a gbuf tensor of rows x blocks through the PPA of a core, or loads
a function table. Its fields are listed below.

.. table:: POST fields

   ===============  ===========  =============================================
   Field            Bits         Meaning
   ===============  ===========  =============================================
   opcode           dw0[7:0]     0x04
   core             dw0[8]       Core
   table_load       dw0[9]       Load the table of func from in_base
   in_fi32          dw0[10]      Input is FI32
   in_masked        dw0[11]      Input is a masked tensor (3.3, 3.4)
   out_fmt          dw0[13:12]   As TMATMUL
   out_masked       dw0[14]      As TMATMUL
   in_fp8           dw0[15]      Input is MXFP8
   rows             dw1[12:0]    1 to 4,096
   func             dw1[15:13]   As TMATMUL
   blocks           dw1[23:16]   1 to 128
   pp controls      dw1[31:24]   As TMATMUL
   in_base          dw2[15:0]
   in_pitch_k       dw2[31:16]
   in_pitch_g       dw3[15:0]
   out_pitch_k      dw3[31:16]
   out_base         dw4[15:0]
   out_pitch_g      dw4[31:16]
   bias_arg         dw13         As TMATMUL
   scale_arg        dw14         As TMATMUL
   aux_a, aux_b     dw15         As TMATMUL
   ===============  ===========  =============================================

POST reads tile (g, k) of its input, for row group g and block k, at in_base +
g x in_pitch_g + k x in_pitch_k, as an FI32 tile of the same rows with
in_fi32, an MXFP8 tile with in_fp8, and an MXINT8 tile with neither. It runs
the stages of 5.6.1 except rotary and writes tile (g, k) of the output at
out_base + g x out_pitch_g + k x out_pitch_k. out_fmt none is malformed for
POST unless table_load is set. Apart from a table load, a POST with both
in_fi32 and in_fp8 set, or with comb_fp8 set and combine 0, is malformed. A
POST whose output is its input, with the same base, pitches and format, runs
in place; any other overlap of input and output gives results that are not
specified.

A table load is issued to core 0 only, and is malformed with core 1, with a
func of none or with an out_fmt other than none. It reads the function's
table image of 5.10.5 from in_base, the Words column of 5.10.1 for the
build, and a word of it beyond the gbuf makes the command malformed. The
fields other than core, table_load, func, out_fmt and in_base are not used
and not checked, except that the reserved bits must be zero. The PPA of
core 0 starts the load when every earlier command of that PPA has finished,
reads the words on its read port and writes them to the engine in order.
The load completes and releases its regions after the last word is in the
tables. A table load writes the table pseudo-region of the scoreboard and a
command with a function reads it, so a load waits for earlier lookups to
release and later lookups wait for the load.

5.8 REDUCE
----------

REDUCE computes a row maximum, sum or sum of squares over a gbuf tensor of
rows x blocks and writes one FI32 value per row as a vector. Its fields are
listed below.

.. table:: REDUCE fields

   ===============  ===========  =============================================
   Field            Bits         Meaning
   ===============  ===========  =============================================
   opcode           dw0[7:0]     0x05
   core             dw0[8]       Core whose PPA ports the reduction unit uses
   kind             dw0[10:9]    0 max, 1 sum, 2 sum of squares
   in_fi32          dw0[11]      Input is FI32 (max only)
   in_masked        dw0[12]      MXINT8 or MXFP8 input is a masked tensor
                                 (3.3, 3.4)
   in_fp8           dw0[15]      Input is MXFP8
   rows             dw1[12:0]    1 to 4,096
   blocks           dw1[23:16]   1 to 128
   in_base          dw2[15:0]
   in_pitch_k       dw2[31:16]
   in_pitch_g       dw3[15:0]
   out_base         dw3[31:16]   FI32 vector, one value per row
   ===============  ===========  =============================================

Tile (g, k) of the input, for row group g and block k, is at in_base + g x
in_pitch_g + k x in_pitch_k, an FI32 tile of the same rows with in_fi32, an
MXFP8 tile with in_fp8, and an MXINT8 tile with neither (4.1). Row r of the
tensor holds blocks x BLOCK values. The result of row r is value r of the FI32
vector at out_base (4.2). The vector takes ceil(rows / (BLOCK / 4)) words, and
the lanes of its last word past the last row are written as zero.

The kinds are defined below. An MXINT8 element m of a block with exponent E
has the value m x 2^E, and an MXFP8 element has its value of 3.4. With
in_masked, an MXINT8 element of -128 and an MXFP8 element of 0xFF are masked.
An FI32 input value equal to the mask code is masked whatever in_masked says.

* **Max** (kind 0). The largest value of the row, masked values left out,
  rounded by 3.2 (so the result is normalized, and exact except for an
  MXFP8 block exponent below -119, 3.5). A row whose every value is masked
  gives the mask code.
* **Sum** (kind 1, MXINT8 or MXFP8). For each block k of the row in order,
  the exact integer S_k, the sum of its elements that are not masked, is
  added to the running FI32 value v by v = round(v + S_k x 2^E_k), starting
  from v = 0, with round() the rounding of 3.2. The elements and E_k are the
  integers and the operand exponent with which the block enters the array
  (3.6), so an MXINT8 block is summed as stored and an MXFP8 block after
  its rounding onto its MXINT8 grid. A fully masked row gives zero.
* **Sum of squares** (kind 2, MXINT8 or MXFP8). As the sum, with S_k the sum
  of the squares of the elements that are not masked and the block's value
  S_k x 2^(2 E_k). Block values below the FI32 range round towards zero and
  values above it saturate by 3.2, at the add where they occur.

Because the sums work on the blocks exactly as the array takes them, the
row sum of a softmax's probabilities matches the probabilities that a later
TMATMUL reads.

REDUCE with in_fi32 and a kind other than max, in_fi32 and in_fp8 both set,
kind 3, a core not present, rows or blocks out of range, a pitch below the
tile it holds, or an input tile or the output vector reaching beyond the gbuf
is malformed. Overlap of the input and the output vector gives results that
are not specified.

**Schedule.** One reduction unit (cpr_red) serves both cores and runs one
REDUCE at a time. A core hands it a REDUCE once every earlier command of the
core has left the PPA, and takes no further command until the REDUCE has
completed. The unit reads and writes on the PPA read and write ports of the
core whose REDUCE it runs. When both cores have a REDUCE waiting, the unit
takes them in turn, and the REDUCE of one core waits until the other's has
completed. The unit reads the tiles of row group g for k = 0 to blocks - 1,
the exponent word of an MXINT8 or MXFP8 tile first, and keeps the running
values of the group's BLOCK rows in BLOCK row contexts. In the group's last
block it writes each vector word as soon as the rows of its lanes are final,
so the vector words of a group go out while its last tiles are read. The
reduction unit's busy and stall counters (engine 4, section 8) count the unit.

**Rate.** The unit takes one gbuf word a cycle: 32 MXINT8 elements a cycle
(a tile of 32 rows is 33 words with its exponent word) or 8 FI32 values a
cycle. The rate is that of the unit, not of a core: while both cores issue
REDUCE commands, their commands alternate and each core receives half of it
on average, 16 MXINT8 elements a cycle. A maximum updates its row context in
the cycle it leaves the candidate queue. A sum or sum of squares adds each
block value to its row context through one FI32 adder, and a row context
takes its next block value at the earliest 11 cycles after the last one. The
tiles of a sum or sum of squares with fewer than 10 rows (fewer than 11
words) are therefore read at one tile per 11 cycles. The row that completes
a vector word of a sum or sum of squares is taken at the earliest 11 cycles
after the row that completed the previous vector word, so each vector word
after the first can cost up to 11 - BLOCK / 4 cycles. A full group of K
blocks takes about 33 x K cycles (make test-unit-red, rate cases).

**Events and abort.** Release and completion are given together, once the
last vector word has been written in its bank. On an abort the unit
issues no further read, drops the words that it has read and finishes the
vector word that it is writing, if any, before it gives its events. A vector
word whose rows were not all final is not written, and the words written
before the abort keep their values. A core
also holds a REDUCE back until the operand and partial-sum reads of an
aborted TMATMUL have ended, which can be after that TMATMUL has left the
PPA.

5.9 TMU
-------

TMU moves tile rows of MXINT8 and MXFP8 tensors with their exponent bytes.
Its fields are listed below.

.. table:: TMU fields

   ===============  ===========  =============================================
   Field            Bits         Meaning
   ===============  ===========  =============================================
   opcode           dw0[7:0]     0x06
   kind             dw0[9:8]     0 copy, 1 zero fill, 2 V append
   src_fp8          dw0[10]      V append source is MXFP8 (else MXINT8)
   dst_fp8          dw0[11]      V append destination is MXFP8 (else MXINT8)
   src_base         dw1[15:0]    Source tile
   src_row          dw1[20:16]   First source row
   rows             dw1[26:21]   Rows per move, 1 to BLOCK
   dst_base         dw2[15:0]    Destination tile
   dst_row          dw2[20:16]   First destination row, or append position
   count1, count2   dw3          Repeats, 1 or more each (bits 15:0, 31:16)
   src_stride1, 2   dw4          Words (bits 15:0, 31:16)
   dst_stride1, 2   dw5          Words (bits 15:0, 31:16)
   ===============  ===========  =============================================

A TMU command runs count2 x count1 moves, count1 innermost. Move (c1, c2)
takes the source tile at src_base + c1 x src_stride1 + c2 x src_stride2 and
the destination tile at dst_base + c1 x dst_stride1 + c2 x dst_stride2.

**Copy** (kind 0) writes source rows src_row to src_row + rows - 1 into
destination rows dst_row to dst_row + rows - 1. Each row word is copied, and
the row's exponent byte is copied from byte src_row + r of the source tile's
word 0 into byte dst_row + r of the destination tile's word 0. The other bytes
of the destination exponent word keep their value. Head split and merge,
reshape and concatenation are copies with suitable strides. Appending a K
row to a K cache tile is a copy of one row to row dst_row.

**Zero fill** (kind 1) writes destination rows dst_row to dst_row + rows - 1
as zero and their exponent bytes as -128 (0x80). The source fields are not
used and must be zero.

**V append** (kind 2) merges one token into a V tile, whose rows are channels
and whose blocks run along tokens. Source row src_row of the source tile holds
the token's values for BLOCK channels with one exponent. For each destination
row c from 0 to rows - 1, element dst_row of that row is replaced by element c
of the source row, and the row is requantized: the merged block is the
requantization to the destination format (3.3 or 3.5, not masked) of the FI32
conversions (3.3 or 3.5, not masked) of its BLOCK values, the older ones in
the destination format at the row's old exponent and the new one in the source
format at the source exponent. A new value beyond the block's range therefore
raises the block exponent and rounds the older elements again, and a row whose
older elements are all zero takes the exponent that requantization gives the
new value alone. The requantized row and its exponent byte are written back.
Rows at and beyond rows are not changed.

The checks below make a TMU command malformed: a reserved kind (3), rows of 0
or above BLOCK, src_row + rows or dst_row + rows above BLOCK for copy,
dst_row + rows above BLOCK for zero fill, src_fp8 or dst_fp8 set for copy or
zero fill, rows above BLOCK or src_row or dst_row at or above BLOCK for V append
(possible only where BLOCK is below 32), a count of 0, a non-zero source field
for zero fill, a word reaching beyond the gbuf, or a source word range that
meets the destination word range. Each range runs from the first to the last
word that the command's moves read (source) or write (destination), exponent
words included; a V append's destination range ends at row rows of its last
tile. Source and destination may lie in one region, which is no hazard for the
command itself.

The tensor unit reads and writes one word a cycle on its own gbuf ports when
no other port competes for the bank. Its release and completion events are
both given when its last gbuf write has been performed. On an abort it
issues no new read, writes back every word it has read, and then completes,
so the command ends on a whole word.

5.10 Table Engine
-----------------

The function stage (5.6.1, step 5) evaluates exp, reciprocal, inverse square
root and SiLU in the table engine (cpr_lut). The engine has eight lanes and
takes eight values a cycle, shared by the PPAs of both cores. Each value is
reduced to a 16-bit reduced input u and an output exponent, u selects a
segment of a table of chords, a residual curve is added, and the table value
is scaled to the result and rounded once to FI32 (3.2). The tables are held in flops and
loaded by POST with table_load (5.7). The definition below is bit-exact,
and the reference model implements it in ``cprmodel/lut.py``.

5.10.1 Table Value
~~~~~~~~~~~~~~~~~~

A function's table has 2^K segment entries and 2^(A + B) residual slots.
Entry i holds a 16-bit unsigned base b, a 12-bit signed slope d and, for
SiLU alone, a 4-bit scale s (0 for the other functions). Residual slot
(g, c) holds a signed 8-bit knot r(g, c). The reduced input u splits as
listed below, with T = 16 - K and W = T - B.

.. table:: Fields of the reduced input

   ==========  =====================  ========================================
   Name        Bits of u              Meaning
   ==========  =====================  ========================================
   i           u[15:T]                Segment
   t           u[T-1:0]               Position in the segment
   g           u[15:16-A]             Residual group (the top A bits of i)
   c           t[T-1:W]               Residual cell
   w           t[W-1:0]               Position in the cell
   ==========  =====================  ========================================

The residual curve of a group is zero at both ends of every segment and
piecewise linear between the knots r(g, 1) to r(g, 2^B - 1). Slot c = 0 of
every group is not used and is loaded as zero. With r0 = r(g, c) (0 when
c = 0) and r1 = r(g, c + 1) (0 when c = 2^B - 1), the table value is

   m = b + ((d x t x 2^SS + (r0 x 2^W + (r1 - r0) x w) x 2^(RS + B)
   + 2^(T - 1)) >> T),

where >> is an arithmetic shift (a floor). It stands for m x 2^-(16 + s).
The generator keeps m between 1 and 2^16 - 1 for every u, so m is an
unsigned 16-bit value. The line and the residual are added before the one
rounding shift, and the generator limits each step between knots so that no
piece changes the sign of the slope, so m is monotonic in u. The shifts SS
and RS and the field widths are fixed per function, as listed below.

.. table:: Table shapes

   ========  ===  ===  ===  ===  ===  =======  ==========  =====  ==========
   Function  K    A    B    SS   RS   Entries  Knots used  Bits   Words
   ========  ===  ===  ===  ===  ===  =======  ==========  =====  ==========
   exp       2    1    2    3    1    4        6           160    1
   recip     2    2    2    3    2    4        12          208    1
   rsqrt     3    3    1    2    1    8        8           288    2
   SiLU      4    4    3    5    6    16       112         1,408  6
   ========  ===  ===  ===  ===  ===  =======  ==========  =====  ==========

An entry takes 28 bits (32 for SiLU) and a used knot 8 bits, so the four
tables hold 2,064 bits of flops. The word counts are for the default build
(8 items a word). The reduced build holds 2 items a word, so its tables take
3, 4, 6 and 24 words.

The work of a value splits into nine steps of about two 32-bit adds at
2.22 ns, so a result returns nine cycles after its value is taken. The first
step registers the input. The exp product F x L takes the second and third
steps, and the other functions pass their operand through them. The fourth
step holds the shift of the reduction, the table and residual selection and
the special inputs, the fifth the 12 x 14-bit slope product with the
residual r1 x w + r0 x (2^W - w), taken as two 8 x 12-bit products in one
sum, and the sixth their sum with the base. The
24 x 16-bit output product (F x m for SiLU, the sign of the result for the
others) takes the seventh step and part of the eighth, which also finds the
leading sign bits and the shift of the output rounding of 3.2. The ninth
step shifts and rounds.

5.10.2 Range Reduction
~~~~~~~~~~~~~~~~~~~~~~

The input is an FI32 value x = F x 2^E. For the reciprocal and the inverse
square root, the magnitude of F is written as 2^p + f, with p the position
of its leading one, so that x = (1 + f / 2^p) x 2^e with e = p + E. The
mantissa fraction is truncated to 16 bits as q = floor(f x 2^16 / 2^p). An input with E = -128
and a fraction of any size is reduced in the same way. The reduction of each
function, the reduced input u and the exact result before rounding are
listed below, with m and s from 5.10.1.

.. table:: Reduction per function

   ========  =====================================  ============================
   Function  Reduced input u                        Result before rounding
   ========  =====================================  ============================
   exp       y = floor(F x L x 2^(E - 7)),          m x 2^(n + 1 - 16 - s)
             L = 12,102,203 (2^23 log2 e rounded),
             n = y >> 16, u = y[15:0]
   recip     u = q                                  sign(F) x m x 2^(1 - e - 16 - s)
   rsqrt     u = {e[0], q[15:1]}                    m x 2^(1 - floor(e / 2) - 16 - s)
   SiLU      v = floor(x x 2^12), u = v + 2^15      F x m x 2^(E - 16 - s)
   ========  =====================================  ============================

The tables hold these functions of the reduced input, sampled at the centre
of each step of u: 2^(u / 2^16 - 1) for exp, 1 / (2 (1 + u / 2^16)) for the
reciprocal, 1 / (2 sqrt(1 + 2u / 2^16)) for the lower half of the inverse
square root and 1 / (2 sqrt(4u / 2^16)) for its upper half (an odd e), and
the sigmoid 1 / (1 + e^(-(u - 2^15) / 2^12)) for SiLU. SiLU is x times that
sigmoid, and the product with the exact x is rounded once. The tables of
exp, the reciprocal and the inverse square root give exactly 2^15 at u = 0,
so exp(0) = 1 and the reciprocal of 2^k, and the inverse square root of
2^2k, are exact.

5.10.3 Special Inputs
~~~~~~~~~~~~~~~~~~~~~

Every result is rounded by 3.2, so a value beyond the FI32 range saturates
to Largest and one below 2^-129 becomes zero. A word with F = 0 is zero
whatever its exponent. Largest and Most negative are ordinary values. The
results of the special inputs are listed below.

.. table:: Special inputs

   ======================  ==============  ==============  ==============  ==============
   Input                   exp             recip           rsqrt           SiLU
   ======================  ==============  ==============  ==============  ==============
   Mask code               Zero            Mask code       Mask code       Mask code
   Zero                    1.0             Largest         Largest         Zero
   Largest                 Largest         Zero            2^-75 approx.   Largest
   Most negative           Zero            Zero            Zero            Zero
   Negative                Computed        Computed        Zero            Computed
   ======================  ==============  ==============  ==============  ==============

The ranges beyond those of 5.10.4 are covered as follows.

* exp is computed for every x with E below 8. n above 150 gives Largest and
  n below -154 gives zero (these follow from the rounding anyway), so exp
  is computed up to about 104 and underflows below about -89. An x with E
  of 8 or more (a magnitude of 2^29 or more) gives Largest when positive and zero
  when negative.
* The reciprocal and the inverse square root are computed over the whole
  FI32 range. Their results leave the FI32 range only through the rounding.
* SiLU gives x itself for x of 8 or more (the sigmoid is then 1, an error of
  at most 3.4 x 10^-4) and zero for x below -8 (the magnitude of silu(x)
  is then below 2.7 x 10^-3).

5.10.4 Accuracy
~~~~~~~~~~~~~~~

The specification's limit is a mean absolute percentage error (MAPE) below
0.1 % against NumPy float64 for each function over its range: exp on
[-16, 0], the reciprocal and the inverse square root on [2^-16, 2^16] and
SiLU on [-8, 8]. ``make lut-mape`` measures it with the committed tables on
10^5 uniform points per function, plus 10^5 log-uniform points for the
reciprocal and the inverse square root. The input is the FI32 rounding of
each point, and the reference is float64 of that input. The figures below
are its output.

.. table:: Measured error (make lut-mape)

   ========  ========  ===========
   Function  MAPE %    Max APE %
   ========  ========  ===========
   exp       0.0204    0.0511
   recip     0.0185    0.0741
   rsqrt     0.0314    0.1177
   SiLU      0.0429    0.3051
   ========  ========  ===========

Each shape is the smallest of those tried that keeps the MAPE below half
the limit.
Every table value is monotonic in u, across segment ends and across the wrap
to the next exponent, so exp, the reciprocal, the inverse square root and
SiLU for x of 0 or more are monotonic. SiLU below its minimum (x below
-1.28) is not, because the sigmoid is constant over each 2^-12 step of x.
Within a step the result can rise by up to 2^-12 / -x of its value, at
most 1.9 x 10^-4.

5.10.5 Table Image
~~~~~~~~~~~~~~~~~~

A table is a list of 32-bit items in gbuf words, item j in lane j mod
(BLOCK / 4) of word in_base + floor(j / (BLOCK / 4)), lane l at bits
32l + 31 to 32l. A table load of func reads the function's word count (the
Words column of 5.10.1) from in_base. The items are laid out as listed
below, and the unused bits and the lanes after the last item are written
as zero.

.. table:: Table items

   ======================  ============  =========================================
   Item                    Bits          Content
   ======================  ============  =========================================
   i, for i below 2^K      15:0          Base b of entry i (unsigned)
   \                       27:16         Slope d of entry i (signed)
   \                       31:28         Scale s of entry i (SiLU only)
   2^K + floor(k / 4)      Byte k mod 4  Residual slot k = g x 2^B + c (signed)
   ======================  ============  =========================================

The tables are generated by ``dv/model/gen_tables.py``, which fits the chords
and the residual knots by least squares, and the image is committed as
``dv/model/tables/cpr_tables.hex``. The file lists each function's words as
hexadecimal, lane 0 in the lowest bits. The model reads its tables from that
file.

6 Command Processing
====================

6.1 Rings and Jobs
------------------

There are NUM_RINGS rings. Each has a base byte address (64-byte aligned), a
size of 2^n commands (n from 1 to 15), a 16-bit tail written by the host and
a 16-bit fetch pointer kept by the NPU. Both pointers count commands and run
freely modulo 2^16. Slot p of a ring lies at base + 64 x (p mod size). The
ring holds tail - fetch commands when that difference, taken as a signed
16-bit number, is positive, and is empty otherwise. The host keeps the
difference at most the ring size.

Every job starts with a JOB command. The fetcher reads commands in bursts of
up to eight, never across a 4 KB boundary or the end of the ring, for the
running job and, once all of it is fetched, for the next job of the same
ring. It switches rings only between jobs, round robin among enabled rings
with work. Jobs are serialized. The first command of a job issues only after
every command of the previous job has completed. When a job ends the ring's
completed-job count is incremented, and the job-done interrupt of the ring is
raised if its JOB asked for it. An aborted job is not counted and raises the
error interrupt instead, so the count tells the host how many jobs ran to
their end.

A job has started once its JOB command has reached issue (6.2). The fetch
pointer that RING_r_FETCH reports counts the commands of started jobs whose
data has arrived. It moves back only when the host writes it, so a slot
below it can be reused by the host at once. Once the running job is fully
requested, the fetcher picks the next job by round robin, which may be on the
same ring, and fetches it ahead of its start. Commands fetched past the end
of a job are dropped and fetched again for the next job.

A job fetched ahead does not start if its ring is disabled when its JOB
reaches issue, or if the host has written the ring's base, size or fetch
pointer since the job was fetched. It is dropped with every later command of
its ring that has been fetched, and the ring is fetched again from the fetch
pointer once it is enabled. A dropped job is not counted and raises no
interrupt. The base, size and fetch pointer of a ring can be written only
while the ring is disabled and no job of it runs.

A first command of a job that is not a JOB command is a framing error. It is
logged, and the ring is disabled. Its fetch pointer stays at the failing
command, or at the first job of the ring fetched ahead of it if that job had
not started. A JOB command inside a job is malformed.

6.2 Issue
---------

Commands issue in order, at most one a cycle. A command issues when a tag is
free, its engine can take it and the region scoreboard (6.3) finds no hazard
for it. Later commands wait behind a command that cannot issue.
The engine queues hold four DMA commands, two commands for each core and two
for the tensor unit, not yet taken by their engine. An engine takes a command
when it starts it, and the DMA tracks its started commands itself. Each
issued command takes one of 16 tags, which is freed by the engine's
completion event. Every engine reports two events per tag. Release means
that the command's last gbuf access has been performed in its bank.
Completion means that the command has no effect left outside the NPU. For a
store that is its last write response. FENCE, SIGNAL and job end wait for
completion of every earlier command of the job.

The decoder derives from each command the set of gbuf regions that it reads
and the set that it writes, as the bounding word range of each operand
divided into regions of 512 words. The operands include the bias and
rescale vectors, the combine tensor and the cos and sin tables of rotary.
The range of a cos or sin table is taken from the table's base rather than
from the tile of the command's first position. A 33rd pseudo-region stands
for the function tables. The scoreboard orders every gbuf hazard between commands,
whether they run on one engine or on different ones. A program therefore
needs no FENCE between a load and a TMATMUL on its data, between a TMATMUL
and a store of its output, or between any two commands that read or write
the same region.

Hazards in system memory are not tracked. Any two system-memory transfers
that overlap and of which at least one is a store must be separated by a
FENCE, because writes on different AXI IDs are not ordered.

6.3 Scoreboard and Sync Rules
-----------------------------

The scoreboard holds, for each of the 33 regions, a writer valid bit with the
tag of its writer and one reader bit per tag. A command that issues becomes
the writer of every region it writes and sets its reader bit in every region
it reads. It holds these entries until its release. A command waits at issue
while one of its regions conflicts with an earlier command that has not yet
released, as in the table below. Readers share a region. Because release
follows the last gbuf access, a store frees its region once its data has been
read, before its write responses return.

.. table:: Hazards checked at issue

   =====================  =========================  ==========  ============
   New command            Earlier command            Hazard      Outcome
   =====================  =========================  ==========  ============
   Reads a region         Writes it                  RAW         Waits
   Writes a region        Writes it                  WAW         Waits
   Writes a region        Reads it                   WAR         Waits
   Reads a region         Reads it                   none        Issues
   =====================  =========================  ==========  ============

The rules below were settled with the protocol models (Protocol Models,
section 5). The scoreboard and the sync logic follow them as built.

* The hazard check and the tag allocation of a command take place in one
  issue cycle against the registered scoreboard. A command that reads and
  writes one region is checked against the state before its own allocation.
* Release, completion and queue pops are seen by the issue stage one cycle
  later. A tag freed in one cycle can be allocated in the next at the
  earliest. Release clears every writer entry and reader bit of its tag in
  one cycle, and several engines may release in the same cycle.
* FENCE and job end take no tag and wait until no tag of the job is in use.
* In the cycle an abort is taken, issue stops and every command not yet
  started is removed with its regions cleared and its tag freed. A command
  that starts in that cycle counts as started. Started commands keep their
  regions until they release, so the scoreboard is empty when the aborted
  job ends.
* WAIT reads the registered counter, so a signal that arrives in one cycle
  satisfies a WAIT from the next. The counter's next value is the count plus
  the increment minus the decrement, so a signal and a WAIT in one cycle lose
  nothing.
* SIGNAL enters the outbound queue only when every earlier command of its job
  has completed and the queue has room. A job may end with its signal still
  queued. An abort does not wait for the outbound queue and leaves it and the
  counters unchanged. Reset empties the queue and zeroes the counters. An NPU
  in reset drives neither request nor acknowledge.
* A job that only signals a waiting job on a peer follows the same ring rule
  as jobs with WAIT (5.4), or it can be starved behind a waiting job.
* After an abort on both peers, the host zeroes the counters only when both
  jobs have ended and both outbound queues are empty. STATUS bit 3 (section 8)
  reports an empty outbound queue.

6.4 Order of Meeting Requests
-----------------------------

The outcomes below hold where two requests meet.

.. table:: Meeting requests

   =============================================  =============================================
   Case                                           Outcome
   =============================================  =============================================
   Tail write in the cycle a fetch is decided     The fetch uses the old tail. The new commands
                                                  are fetched by a later burst. None is lost.
   Ring base, size or fetch pointer written       Refused with PSLVERR, no effect
   while enabled or while a job of the ring runs
   Ring disabled while a job of it runs           The job runs to its end. No further job of
                                                  the ring starts, including one already
                                                  fetched (6.1).
   Inbound signal in the same cycle as a WAIT     The WAIT sees the counter after the increment
   on its ID                                      of the cycle before. It passes one cycle
                                                  later. No signal is lost.
   APB access during reset                        PREADY is low. No access takes place.
   APB access during quiesce                      Served normally
   Two engines on one gbuf bank                   The older request wins, ties by fixed port
                                                  order. Both complete.
   Host abort while no job runs                   No effect
   =============================================  =============================================

7 Errors and Abort
==================

An AXI error response (SLVERR or DECERR) on a DMA data burst, a malformed or
unsupported command, or a host abort aborts the running job. Issue stops.
Commands that have not started are removed from the engine queues and their
tags freed. Started commands finish, a TMATMUL at its current output tile.
The DMA issues no new bursts and waits until every outstanding read has
returned its last beat and every write its response, so every burst retires
exactly once. Read beats after the error are still written to the gbuf. Tags
are freed by the normal release and completion rules, and the job ends when
no tag is in use. At that point the DMA realignment state and ID rotation
return to their reset values, an error-log entry is written, the error
interrupt is raised, and the fetcher moves the ring's fetch pointer to the end
of the job by its length. If the end of the job lies beyond the tail, the
ring stays empty until the host posts past it (6.1), so commands of an older
lap are never run.

The entry's command index is the command's ring pointer (6.1). It is that
of the failing burst's command for an AXI data error, of the rejected
command for a malformed or unsupported one, of the next command of the job
not yet issued for a host abort, and of the command whose read failed for a
fetch error. For an AXI error the entry also holds the burst's ID and
response, and the start address of a data burst, or the address of the
command whose read failed for a fetch error.

An error on a command fetch read belongs to the job whose command was being
fetched. A job has started once its JOB command has reached issue. A fetch
error in a running job aborts it as above. If the job has not started, it is
dropped without an abort, the error is logged when its JOB reaches issue (at
once if the JOB itself failed), and the fetch pointer, which has not counted
the job (6.1), stays at the job's start so that the host can retry it. Errors
of several jobs that have not started, on one ring or on several, and of a
job fetched again after its error, are each logged when the JOB of the
failed copy reaches issue, in the order in which those JOBs were fetched. In
every case the ring is disabled until the host enables it again, and the
ring's stopped state holds until the host has seen the enable bit cleared. A
ring whose running job is aborted by a fetch error is not fetched before
that abort ends, even if the host enables it earlier. Fetching then resumes
at the end of the job, so the commands of the aborted job are never fetched
again. A running job of another ring is not affected.

A fetch error takes effect at the last beat of the command whose read
failed, and discards every command read then in flight, of either ring. So
do a move of a ring (a write of its base, size or fetch pointer, or a JOB
dropped at issue) for the reads of that ring, a command whose last beat
arrives in the cycle of the move included, and the end of an abort for the
reads of the aborted job. A command read past the end of its job in the
job's first burst is discarded as well (6.1). The response to a discarded
read is not a fetch error and is not logged, because its commands are read
again when their ring is next fetched.

Each started TMATMUL ends on its output tile in progress, or on its first
tile if none was in progress. A core can hold two started commands, so the
abort completes within the time to retire the DMA's outstanding bursts (at
most 16 reads and 8 writes) plus two output tiles of a core (K x 32 cycles
each, plus the drain of the last one, at most BLOCK x BLOCK / 4 cycles at the
slowest PPA rate of 5.6.1), plus 64 cycles. Cycles in which the PPA's writes
wait for their gbuf banks come on top of this bound.

8 Registers
===========

The APB4 slave has a 12-bit byte address and 32-bit registers. Every access
completes with one wait state (PREADY is high in the second cycle of the
access phase). An access to an unmapped address, a write to a read-only
register, or a write that a register refuses ends with PSLVERR and has no
effect. Partial strobes are treated as a full write of the strobed bytes.
The register map is given below.

.. table:: Register map

   =======  ===============  ======  ==============================================
   Offset   Name             Access  Contents
   =======  ===============  ======  ==============================================
   0x000    ID               RO      0x43505231
   0x004    CONFIG           RO      [7:0] BLOCK, [11:8] NUM_CORES,
                                     [19:12] NUM_BANKS, [23:20] NUM_RINGS
   0x008    CONTROL          WO      [0] abort the running job (write 1).
                                     Reads as zero
   0x00C    STATUS           RO      [0] busy, [1] idle acknowledge,
                                     [2] job running, [3] outbound sync
                                     queue empty
   0x010    IRQ_STATUS       W1C     [0] error, set by every error of the
                                     error causes table, logged or dropped,
                                     [1] fence, [2 + r] job done r
   0x014    IRQ_ENABLE       RW      As IRQ_STATUS
   0x020    ERR_STATUS       RO/W1C  [2:0] entries held, [8] overflow.
                                     Writing bit 31 clears the log.
   0x030    ERR_n_CAUSE      RO      n = 0 to 3 at 0x030 + 16n:
                                     [3:0] cause, [5:4] ring, [31:16] command
                                     index
   0x034    ERR_n_ADDR_LO    RO      AXI address bits 31:0
   0x038    ERR_n_ADDR_HI    RO      [7:0] AXI address bits 39:32,
                                     [9:8] AXI response, [13:12] AXI ID
   0x100    RING_r_BASE_LO   RW      r = 0 to 3 at 0x100 + 32r. Bits 31:6 of
                                     the base, bits 5:0 read as zero
   0x104    RING_r_BASE_HI   RW      [7:0] base bits 39:32
   0x108    RING_r_SIZE      RW      [3:0] n, size 2^n commands, 1 to 15. A
                                     value outside 1 to 15 is refused
   0x10C    RING_r_TAIL      RW      [15:0] tail (doorbell)
   0x110    RING_r_FETCH     RW      [15:0] fetch pointer (6.1)
   0x114    RING_r_ENABLE    RW      [0] enable. Cleared by the NPU on a
                                     framing or fetch error. Setting it is
                                     refused while SIZE is 0
   0x118    RING_r_JOBS      RO      Completed jobs, 32 bits, wraps
   0x200    SYNC_COUNT_i     RW      i = 0 to 15 at 0x200 + 4i, [7:0] counter
   0x300    BUSY_e_LO        RO      e = 0 to 15 at 0x300 + 16e, busy cycles
                                     bits 31:0
   0x304    BUSY_e_HI        RO      [15:0] bits 47:32, as kept by the last
                                     read of BUSY_e_LO
   0x308    STALL_e_LO       RO      Stall cycles bits 31:0
   0x30C    STALL_e_HI       RO      [15:0] bits 47:32, as kept by the last
                                     read of STALL_e_LO
   =======  ===============  ======  ==============================================

Registers of rings, engines or log entries that the build does not have are
unmapped. The error causes are listed below.

.. table:: Error causes

   =====  ==================================================
   Code   Cause
   =====  ==================================================
   1      AXI error response on a DMA data burst
   2      AXI error response on a command fetch
   3      Malformed command
   4      Unsupported command
   5      Framing error (first command of a job not JOB)
   6      Host abort
   7      Sync counter overflow
   =====  ==================================================

The error log holds four entries in arrival order. An error that finds it full
sets the overflow flag and is dropped. The interrupt output is high while any
bit of IRQ_STATUS AND IRQ_ENABLE is set.

Each engine has a 48-bit busy counter and a 48-bit stall counter, which count
the cycles in which the engine is busy or stalled and wrap at 2^48. A read of
the low half of a counter keeps its high half as it was in that cycle, and
the high-half register returns the kept value, so that reading LO and then HI
gives one 48-bit value. The engines are numbered as in the table below,
which gives 9 engines in the default build and 7 in the reduced build.

.. table:: Activity counters

   ========  ====================  ==========================================  ==========================================
   e         Engine                Busy                                        Stalled
   ========  ====================  ==========================================  ==========================================
   0         Command processor     A job is running, a tag is in use, or the   A decoded command waits at issue for a
                                   fetcher, command buffer or decoder holds    tag, its engine queue, a hazard, or as
                                   work                                        FENCE, SIGNAL or WAIT
   1         DMA                   A command, row, burst or outstanding        A burst or beat waits for AXI ready, or
                                   transfer is in progress                     a row waits for a gbuf port
   2         Tensor unit           A TMU command is in progress                A gbuf access waits for its bank
   3         Table engine          A table load runs, or a PPA holds values    A PPA's function value waits for its
                                   with a function between acceptance and      share of the engine (5.6.1)
                                   output
   4         Reduction unit        A REDUCE command is in progress             A read of the unit waits for its bank
   5 + 2c    Array of core c       A TMATMUL holds the array, its operand      A K step waits for operand rows, the
                                   fetch or an accumulator buffer              stationary tile or accumulator room
   6 + 2c    PPA of core c         An output tile or POST input is in the PPA  A PPA read or write waits for its bank
   ========  ====================  ==========================================  ==========================================

Every engine of the table above is connected in both builds.

9 Reset and Quiesce
===================

Reset is synchronous and active low, for the one clock domain. While
``i_rst_n`` is low no port accepts or offers a transfer: ARVALID, AWVALID,
WVALID, RREADY, BREADY, PREADY, the sync request and acknowledge outputs and
the interrupt are low. Control state is reset, datapath registers and RAM
contents are not. Registers return to zero, rings are disabled, queues are
empty and the sync counters are zero. A signal still in the outbound sync
queue is lost. The reset input is registered inside. The register block
enters reset with the input and leaves it one cycle after the input rises.
The other logic enters reset one cycle after the input falls and leaves it
two cycles after the input rises, so it is held in reset for at least two
cycles. The port outputs above are low from the first cycle with
``i_rst_n`` low until the logic that drives them has left reset, after a
reset of any length, a single cycle included. The first cycle with
``i_rst_n`` high accepts the setup phase of an APB access, so an access or a
doorbell that starts in it completes normally. The AXI and sync outputs stay
low in the first two cycles with ``i_rst_n`` high, and an inbound sync
request that is held across the reset is taken once, from the third cycle. The activity
counters count one cycle behind their engines.

AXI4 cannot cancel a burst. Reset may therefore be applied while the AXI port
is busy only if the interconnect port is reset with the NPU. Otherwise the NPU
is quiesced first. While ``i_stop_req`` is high the NPU issues no new AR or
AW, finishes the W beats of accepted writes and drives ``o_idle_ack`` high
once every read and write has retired. Commands keep issuing to the engines,
whose gbuf work goes on. When ``i_stop_req`` falls, work resumes where it
stopped.

The stop request is registered inside, so it takes effect one cycle after it
is sampled. Counting from the first edge that samples ``i_stop_req`` high as
edge 0, an AR or AW can still be raised at edge 0 but at no later edge, and
``o_idle_ack`` rises at edge 1 at the earliest. ``o_idle_ack`` falls at the
first edge that samples ``i_stop_req`` low.

10 Performance Figures
======================

The figures below are measured in the top-level testbench. Cycles are
counted from the doorbell write to the cycle in which the testbench sees
every job of the case completed. The memory model answers every read
burst 180 cycles after its AR handshake and then returns one 32-byte beat a
cycle, so the read bus carries at most 32 bytes a cycle.

10.1 MAC Utilization
--------------------

A TMATMUL of M streamed rows, N stationary rows and K elements does
M x N x K / (BLOCK x BLOCK) streamed-row cycles of work, each of which keeps
the whole array busy for one cycle. The MAC utilization of a program is the
sum of that work over all of its TMATMUL commands, divided by NUM_CORES times
the measured cycles. The target is at least 85 % for a 128 x 1024 by
1024 x 1024 projection with MXINT4 weights on both cores, whose weights are
streamed into the gbuf in chunks by DMA (make perf-mac).

10.2 Read-Bus Occupancy
-----------------------

The read-bus occupancy is the number of R beats taken at the AXI port
divided by the measured cycles. The target is at least 90 % for a decode
step of 1 x 2048 by 2048 x 2048 with MXINT4 weights (make perf-bus).

10.3 Measured Figures
---------------------

The runs are written by ``dv/model/gen_perf_cases.py``. Both programs
stream the MXINT4 weights through four gbuf buffers, two for each core,
with loads, products and stores ordered by the scoreboard alone, and both
match the reference model bit for bit. Their figures are listed below.

.. table:: Performance figures

   ==============================  ========  ======  ==============  ==============
   Figure                          Target    Cycles  Measured        Make target
   ==============================  ========  ======  ==============  ==============
   MAC utilization (10.1)          >= 85 %   73,242  89.48 %         perf-mac
   Read-bus occupancy (10.2)       >= 90 %   74,346  94.11 %         perf-bus
   ==============================  ========  ======  ==============  ==============
