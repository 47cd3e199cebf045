..
   ============================================================================
   ras_codes.rst : SECDED code and H3 hash definitions
   ============================================================================

#######################
Silverton-HTM RAS Codes
#######################

1 SECDED code
=============

1.1 Code word
-------------

Every protected 64-bit word is stored as a 72-bit Hsiao SECDED code word.
Bits [63:0] hold the data and bits [71:64] hold check bits 0 to 7. Check bit
k is the XOR of every data bit whose H-matrix column has bit k set, and the
column of check bit k is 1 << k. Every column has odd weight and no two are
equal, so a single-bit error is located and any double-bit error gives a
non-zero even syndrome.

The data columns follow one rule. Data bits 0 to 55 take the 56 bytes of
weight 3 in ascending numerical order. Data bits 56 to 63 take 0x1F rotated
left by 0 to 7 places. Each of the eight rows of the H-matrix then has 27
ones, which gives every check bit an XOR tree of the same depth.

The data columns are given in the following table, eight data bits to a line,
lowest bit first.

==========  ====  ====  ====  ====  ====  ====  ====  ====
Data bits   +0    +1    +2    +3    +4    +5    +6    +7
==========  ====  ====  ====  ====  ====  ====  ====  ====
0 to 7      0x07  0x0B  0x0D  0x0E  0x13  0x15  0x16  0x19
8 to 15     0x1A  0x1C  0x23  0x25  0x26  0x29  0x2A  0x2C
16 to 23    0x31  0x32  0x34  0x38  0x43  0x45  0x46  0x49
24 to 31    0x4A  0x4C  0x51  0x52  0x54  0x58  0x61  0x62
32 to 39    0x64  0x68  0x70  0x83  0x85  0x86  0x89  0x8A
40 to 47    0x8C  0x91  0x92  0x94  0x98  0xA1  0xA2  0xA4
48 to 55    0xA8  0xB0  0xC1  0xC2  0xC4  0xC8  0xD0  0xE0
56 to 63    0x1F  0x3E  0x7C  0xF8  0xF1  0xE3  0xC7  0x8F
==========  ====  ====  ====  ====  ====  ====  ====  ====

1.2 Decoding
------------

The decoder computes the syndrome as the check bits of the received data XOR
the received check bits. Its outputs are listed in the following table.

====================  ===================================================
Output                Meaning
====================  ===================================================
data_o                received data with at most one data bit flipped
syndrome_nonzero_o    OR of the eight syndrome bits
corrected_o           the syndrome equals one of the 72 columns
uncorrectable_o       the syndrome is non-zero, not a column and not 0xFF
poison_o              the syndrome is 0xFF
====================  ===================================================

At most one of corrected_o, uncorrectable_o and poison_o is asserted. The
decoding of each syndrome is given in the following table.

==================================  ===============  ===========================
Syndrome                            Outcome          data_o
==================================  ===============  ===========================
0x00                                clean            received data
column of data bit b                corrected        data bit b flipped
1 << k (column of check bit k)      corrected        received data
0xFF                                poison           received data
any other value                     uncorrectable    received data
==================================  ===============  ===========================

syndrome_nonzero_o is only an XOR tree and an OR, so the load pipe can use it
in T+2 and leave correction to T+3. The full classification takes the 72
column compares on top of it.

1.3 Poison
----------

A poisoned word is written with the check bits of its data XOR 0xFF, so it
reads back with syndrome 0xFF and its data unchanged (poison_i on the
encoder). 0xFF is even, so a single-bit error never produces it.

A double-bit error whose two columns XOR to 0xFF cannot be told from poison.
The 72 columns are odd and the 128 odd bytes fall into 64 pairs under XOR with
any even syndrome, so at least 8 column pairs alias every even syndrome. 0xFF
is the only even syndrome that reaches exactly this minimum with the columns
above. The 8 aliasing pairs each join a weight-5 column with its weight-3
complement, as given in the following table.

=========  ==========  =========  ==========
Data bit   Column      Data bit   Column
=========  ==========  =========  ==========
0          0x07        59         0xF8
3          0x0E        60         0xF1
9          0x1C        61         0xE3
19         0x38        62         0xC7
34         0x70        63         0x8F
35         0x83        58         0x7C
50         0xC1        57         0x3E
55         0xE0        56         0x1F
=========  ==========  =========  ==========

The other 2,548 of the 2,556 double-bit errors are reported as uncorrectable.
A single-bit error on a poisoned word is reported as corrected, and loses its
poison, when it hits one of the 16 data bits in the table above. On the other
56 bit positions it is reported as uncorrectable.

2 H3 hash
=========

2.1 Hash function
-----------------

``stv_h3_hash`` computes hash number Index of a key as the XOR, over every key
bit i that is 1, of the low HashBits bits of row [Index][i] of
``stv_h3_table_pkg``. The table holds 4 hashes of 44 rows of 10 bits, and
any smaller key or hash width uses a slice of it. Elaboration fails for a key
wider than 44 bits, a hash wider than 10 bits or an Index above 3.

2.2 Table generation
--------------------

The table is written by ``scripts/gen_h3_table.py`` from splitmix64 seeded
with 0x5354_5648_544D_0001. Draws are taken in the order hash 0 key bits 0 to
43, then hash 1, and so on. A draw whose low 8 bits are zero is discarded, so
every row changes every 8-bit hash, and each row keeps the low 10 bits of its
draw. The script has no inputs, and running it again writes the same file.

2.3 Read signatures
-------------------

The read signature of a thread hashes the 38-bit line address (address bits
[43:6], key bit i being address bit i+6). The signature is split into four
quarters of SigBits/4 bits, and hash h sets a bit of quarter h, with HashBits
equal to log2(SigBits/4). The default configuration uses the four quarters as
given in the following table.

======  =============  ===========
Hash    Bits set       HashBits
======  =============  ===========
0       0 to 255       8
1       256 to 511     8
2       512 to 767     8
3       768 to 1023    8
======  =============  ===========

3 Error event addresses
=======================

Every error event that concerns a line carries its address to the first-error
log, which shows it in ERR_ADDR_LO and ERR_ADDR_HI with ERR_STATUS.ADDR_VALID
set. ADDR_VALID is set whenever the line of the event is known to the unit
that raises it. A data error carries the address of the 8-byte word in error,
and any other event carries the line address with its offset bits zero. An
event without an address carries ADDR_VALID low and reads as address zero.

The address each source gives is listed in the following table.

========================================  ====  ===================================================================
Event                                     Unit  Address
========================================  ====  ===================================================================
DATA_CE or DATA_UE found by a load        DATA  word read by the load
DATA_CE or DATA_UE under a store merge    DATA  word the store data buffer read for the merge
DATA_CE or DATA_UE in a whole-line read   DATA  each word in error, one event per word
DATA_CE or DATA_UE found by the scrubber  DATA  word in error, with the line read from the snoop tag copy
DATA_POISON from a fill                   DATA  each poisoned word of the installed line
DATA_CE or VB_UE in the victim buffer     SIG   word in error
DATA_CE or WB_UE in a writeback entry     WB    lowest word in error of the entry
TAG_PARITY, one copy repaired             TAG   line of the repaired entry
TAG_PARITY or TAG_FATAL, every copy       TAG   line named by the tag bits of copy 0
STATE_PARITY                              TXS   line of the lowest failing set and way, from the snoop tag copy
SIG_PARITY                                SIG   none
FAB_TIMEOUT or FAB_FATAL                  FAB   line of the request, none for TOKEN_ACQ and TOKEN_REL
========================================  ====  ===================================================================

A tag that fails parity in every copy cannot be corrected, so the address is
taken from its tag bits as stored. It is exact when the parity bit itself
flipped, and it differs from the true line in one tag bit when a tag bit
flipped. The ECC abort of a thread with R or W on such a line carries the
same address as its conflict address.

4 Verification
==============

Both codes are checked against reference models in C++ that are written from
the rules above and not from the RTL tables. The unit tests and their results
are listed in the following table.

=============  =====================================================================  ======
Test           Checks                                                                 Result
=============  =====================================================================  ======
unit-secded    1,000 words from a fixed seed, the all-zero and all-one words among    pass
               them. Encoder output, clean and poisoned words, every single-bit
               error, every double-bit error (exactly 8 poison aliases per word),
               every single-bit error on a poisoned word and 64 random triple-bit
               errors per word, compared with the reference decoder
unit-h3        200,000 random keys plus every one-hot key through all 4 hashes at     pass
               38x8, 44x10 and 12x4 bits, against a table regenerated in C++
=============  =====================================================================  ======
