Shared building blocks
======================

The modules in ``rtl/common`` are used by every unit. They hold the check
codes, the memory wrappers, the reset synchronizer, a FIFO and a round-robin
arbiter, so each of these is written and verified once. You compile them
with ``-f rtl/common.f``, which lists ``msf_pkg`` and ``msf_secded_pkg``
ahead of the modules.

SECDED code
-----------

``msf_secded_enc`` and ``msf_secded_dec`` implement an extended Hamming code
for any data width ``DATA_W``. The number of check bits is
``msf_pkg::secded_chk_w(DATA_W)``, that is r Hamming bits with
2^r >= ``DATA_W`` + r + 1, plus one overall parity bit.

.. list-table:: Widths used in the fabric
   :header-rows: 1

   * - Use
     - Data bits
     - Check bits
   * - routing copy of a header (``route_t``)
     - 16
     - 6
   * - header metadata (``meta_t``)
     - 17
     - 6
   * - request message body
     - 30
     - 7
   * - credit message body
     - 38
     - 7
   * - beat word
     - 64
     - 8

The codeword is ``{data, parity, hamming}``. Data bit j takes the j-th
position of 3, 5, 6, 7, 9 and so on, skipping the powers of two, and Hamming
bit i is the exclusive OR of the data bits whose position has bit i set. The
parity bit covers the data and the Hamming bits. The code has no inversion,
so an all-zero data word encodes to an all-zero codeword and an idle link is
a valid one.

The decoder recomputes the Hamming bits and forms the syndrome. The result
follows the usual rules of the code.

.. list-table:: Decoder results
   :header-rows: 1

   * - Syndrome
     - Overall parity
     - ``corr_o``
     - ``uncorr_o``
     - ``data_o``
   * - zero
     - even
     - 0
     - 0
     - received data
   * - position of a data bit
     - odd
     - 1
     - 0
     - that bit flipped back
   * - zero or a power of two
     - odd
     - 1
     - 0
     - received data (a check bit was hit)
   * - non-zero
     - even
     - 0
     - 1
     - received data
   * - beyond the last position
     - odd
     - 0
     - 1
     - received data

Both modules are combinational. For 64 data bits the decoder is a 6-level
XOR tree, a 7-bit compare per data bit and one XOR. When you need it in the
same cycle as other work, check the path at the slow corner, and register
the codeword ahead of it if the budget is tight.

.. list-table:: ``msf_secded_enc`` and ``msf_secded_dec``
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``data_i``
     - in
     - ``DATA_W``
     - data to encode
   * - ``cw_o``
     - out
     - ``DATA_W`` + check bits
     - codeword
   * - ``cw_i``
     - in
     - ``DATA_W`` + check bits
     - received codeword
   * - ``data_o``
     - out
     - ``DATA_W``
     - corrected data
   * - ``corr_o``
     - out
     - 1
     - a single error was corrected, in data or check bits
   * - ``uncorr_o``
     - out
     - 1
     - a double error (or a detectable larger one) was found

Header and beat codecs
----------------------

``msf_hdr_enc`` encodes ``route_t`` into both routing copies of ``hdr_t`` and
``meta_t`` into the metadata codeword. ``msf_hdr_dec`` decodes all three.

.. list-table:: ``msf_hdr_dec``
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``hdr_i``
     - in
     - ``hdr_t``
     - received header
   * - ``route_o``
     - out
     - ``route_t``
     - copy A if it decodes, else copy B
   * - ``meta_o``
     - out
     - ``meta_t``
     - corrected metadata
   * - ``route_ok_o``
     - out
     - 1
     - at least one copy decodes, and two decodable copies agree
   * - ``meta_ok_o``
     - out
     - 1
     - the metadata decodes
   * - ``corr_o``
     - out
     - 1
     - any of the three codewords had a single error corrected

Two copies that both decode but differ after correction give ``route_ok_o``
low, because neither can be trusted. ``corr_o`` may be high together with
``route_ok_o`` low.

``msf_beat_enc`` encodes a 256-bit beat as four words of 72 bits
(``beat_t``, word w holds data bits 64 w + 63 to 64 w). ``msf_beat_dec``
returns the corrected data and a corrected, re-encoded ``beat_o`` that a
stage can store or forward. A word with an uncorrectable error is passed on
unchanged in ``beat_o``, so the next stage finds the same error. ``corr_o``
and ``uncorr_o`` are the OR over the four words.

Memories
--------

Every RAM in the design is an instance of one of the two wrappers. In
simulation each is a behavioural model with the storage in a plain array
named ``mem`` (``logic [WIDTH-1:0] mem[DEPTH]``), which a testbench can
read or write hierarchically to inject errors. The array has no reset and
holds X (or the simulator's random value) until written.

.. list-table:: RAM wrappers
   :header-rows: 1

   * - Module
     - Ports
     - Timing
   * - ``msf_ram_sp #(WIDTH, DEPTH)``
     - ``clk_i``, ``en_i``, ``we_i``, ``addr_i``, ``wdata_i``, ``rdata_o``
     - one access per cycle; a read (``en_i`` high, ``we_i`` low) returns
       data in the next cycle, which holds until the next read; a write does
       not change ``rdata_o``
   * - ``msf_ram_1r1w #(WIDTH, DEPTH)``
     - ``clk_i``, ``re_i``, ``raddr_i``, ``rdata_o``, ``we_i``,
       ``waddr_i``, ``wdata_i``
     - one read and one write per cycle; read data appears in the next cycle
       and holds until the next read; a read and a write of the same address
       in one cycle return the old data

The address width is ``$clog2(DEPTH)``, or 1 when ``DEPTH`` is 1. Both
wrappers assert that the controls are never X and that every enabled
address is below ``DEPTH``. With ``MSF_RAM_MACROS`` defined, which only the
synthesis and layout scripts do, an array of 1,024 bits or more is built
from the ASAP7 ``fakeram7`` and ``fakeregfile`` macros listed in
``rtl/macros.f``. Simulation and the proofs keep the behavioural array.
The mapped wrappers take a macro's read output as their read data until the
next read, so a single-port macro must hold ``rd_out`` at the last word read
through its write cycles and its cycles with ``ce_in`` low, and a register
file must hold ``rdata_out`` while ``ren_in`` is low. A macro that shows the
word at the written address, or an unknown value, in those cycles does not
fit.
``make ram-map`` simulates the mapped wrappers against their behaviour.

Reset synchronizer
------------------

``msf_rst_sync`` has ports ``clk_i``, ``rst_ni`` and ``rst_no``. The output
is asserted asynchronously with ``rst_ni`` and released on the second rising
clock edge after ``rst_ni`` rises.

FIFO
----

``msf_fifo #(T, DEPTH)`` is a flop FIFO with a show-ahead head.

.. list-table:: ``msf_fifo``
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``push_i``, ``data_i``
     - in
     - write ``data_i`` at the tail
   * - ``full_o``
     - out
     - ``DEPTH`` entries held
   * - ``pop_i``
     - in
     - remove the head
   * - ``data_o``
     - out
     - the head entry, valid while ``empty_o`` is low
   * - ``empty_o``
     - out
     - no entry held
   * - ``count_o``
     - out
     - entries held, ``$clog2(DEPTH + 1)`` bits

You can push and pop in the same cycle. A push while ``full_o`` is high is
illegal even with a pop in the same cycle, and so is a pop while
``empty_o`` is high. Both are caught by assertions, and neither is guarded
in the logic. ``DEPTH`` need not be a power of two. The pointers and the
count are reset. The storage is not.

Round-robin arbiter
-------------------

``msf_rr_arb #(N)`` grants one of ``N`` requests combinationally. The
search starts at a pointer and wraps, so the grant goes to the first
requester at or above the pointer. When ``adv_i`` is high and a request is
granted, the pointer moves to one past the winner in the next cycle. With
every input requesting and ``adv_i`` high each cycle, each input is granted
exactly once in ``N`` cycles, and no requester that stays asserted is passed
over more than ``N`` - 1 times.

.. list-table:: ``msf_rr_arb``
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``req_i``
     - in
     - ``N`` request bits
   * - ``adv_i``
     - in
     - the grant is taken, move the pointer
   * - ``gnt_o``
     - out
     - one-hot grant, zero without a request
   * - ``idx_o``
     - out
     - index of the granted input
   * - ``vld_o``
     - out
     - any request

Verification
------------

``make unit-common`` runs ``tb_common``. Expected values come from models in
the testbench: a second SECDED encoder written in the textbook position
order, a queue for the FIFO, a pointer model for the arbiter and arrays for
the RAMs.

.. list-table:: Unit test ``tb_common``
   :header-rows: 1

   * - Block
     - What is checked
   * - SECDED, widths 14, 16, 17, 30, 38 and 64
     - encoding against the reference, then on 64 words (all zeros, all
       ones and random) every single-bit flip corrected and, on 16 of
       them, every double-bit flip detected and never reported as corrected
   * - ``msf_hdr_dec``
     - 500 random headers, each clean, with single errors in either copy,
       copy A broken, both broken, copies that decode but differ, and
       metadata single and double errors
   * - ``msf_beat_dec``
     - 1,000 beats with none, one or two flips per word
   * - ``msf_fifo``
     - 6,000 cycles of random push and pop at depth 5 against a queue, in
       phases that reach full and empty
   * - ``msf_rr_arb``
     - 8,000 cycles with 5 inputs against a pointer model, the bound on
       waiting, and equal shares under full load
   * - RAM wrappers
     - 3,000 random cycles each against an array, read hold, same-address
       read and write, and an error injected through ``mem``
   * - ``msf_rst_sync``
     - release after two edges and asynchronous assertion
