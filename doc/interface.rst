Capelin-PSN interface specification
===================================

Capelin-PSN carries scan data to up to 64 cores and repair data to up to 512
SRAM macros in packets. Every packet has a CRC-32, and its body can be
protected by a Reed-Solomon code over GF(2^8). One core, ``cpn_core``, holds
the packet path, the scan network, memory test and repair, and the registers.
Two tops wrap it: ``cpn_top_ground`` with a parallel test port and a TAP, and
``cpn_top_flight`` with AXI4-Stream and APB4.

This document specifies everything you can see at the ports and registers of
both tops. It is written so that a testbench and a reference model can be
built from it without reading the RTL.

Configuration
-------------

Every size comes from one configuration struct, ``cpn_cfg_t`` in ``cpn_pkg``,
passed to either top as the parameter ``CFG``.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
     - Range
   * - ``build``
     - ``BUILD_GROUND`` or ``BUILD_FLIGHT``
     -
   * - ``num_nodes``
     - Cores on the scan network, one node each
     - 1 to 64
   * - ``bus_width``
     - Scan network bus width B in bits
     - 8, 16 or 32
   * - ``channels``
     - Scan channels per core
     - 1 to 32
   * - ``log_depth``
     - Failure-log entries per host and pattern
     - 1 to 16
   * - ``num_macros``
     - SRAM macros
     - 1 to 512
   * - ``geom``
     - Table of four macro geometries
     - see below
   * - ``macro_type``
     - Geometry index of each macro
     - 0 to 3
   * - ``idcode``
     - TAP IDCODE value
     - bit 0 set

A macro geometry (``cpn_geom_t``) has a depth of 64 to 16,384 words (a power
of two), a width of 8 to 144 bits, a column mux of 4, 8 or 16, 1 to 4 spare
columns, 0 to 2 spare rows and a mirror flag. Macros are grouped 32 to an MBIST
engine, so there are ``ceil(num_macros / 32)`` engines. ``CPN_CFG_DEFAULT``
has four nodes, B = 32, eight channels, a log depth of 8 and four macros, in
which macro m has geometry m:

======== ======== ====== ========== ============= ========== ======
Geometry Depth    Width  Column mux Spare columns Spare rows Mirror
======== ======== ====== ========== ============= ========== ======
0        64       8      4          1             0          no
1        1,024    39     8          2             1          yes
2        16,384   144    16         4             2          yes
3        256      72     4          4             2          no
======== ======== ====== ========== ============= ========== ======

Clocks and resets
-----------------

``clk`` runs the whole core at 320 MHz. ``tck`` runs the TAP at up to 40 MHz,
asynchronous to ``clk``. APB4 and AXI4-Stream are in the ``clk`` domain.

``rst_n`` is asserted asynchronously and released synchronously to ``clk``
inside the block. It resets every ``clk`` register, the repair registers and
the node configurations included. While ``rst_n`` is low, and until the third
rising edge of ``clk`` after its release, the ingress port's ready is low, the
egress port's valid is low, and every interrupt and ``repair_ready`` are low.
The first ingress word can be taken at the fourth rising edge after the
release. After reset, every
repair word is zero, every node is inactive, and every sequence number is zero.

``trst_n`` resets the TAP controller, its instruction and the ``tck`` side of
the two register FIFOs, and ``rst_n`` resets their ``clk`` side. A reset of
either domain alone clears both sides of both FIFOs before either side
resumes, so a register request crossing at that time is either carried out
whole or not at all, and a result is either read whole or reported lost. A
TAP reset never disturbs packet traffic, scan or repair. Test-Logic-Reset
reached through TMS resets the TAP state and instruction but not the FIFOs.

A reset reaches the other domain's side of the FIFOs only through a
handshake on that side's clock. That side therefore still completes a
transfer queued before the reset in the first three cycles of its clock
after the reset is asserted: the ``clk`` side can issue a request to the
registers, and a REG_ACCESS capture can take a waiting result. The register
path resumes at most 20 ``tck`` cycles after the reset is released. The
handshake needs ``tck`` to run, so after ``rst_n`` alone with ``tck``
stopped, no TAP request is carried out until ``tck`` has run for up to 20
cycles.

Ports
-----

``cpn_top_ground``
~~~~~~~~~~~~~~~~~~

============================ ====== =============== ==================================================
Port                         Dir    Width           Meaning
============================ ====== =============== ==================================================
``clk``                      in     1               Fabric clock
``rst_n``                    in     1               Fabric reset, active low
``tp_in_data``               in     32              Test port ingress word
``tp_in_valid``              in     1               Ingress word valid
``tp_in_ready``              out    1               Ingress word taken when valid and ready
``tp_out_data``              out    32              Test port egress word
``tp_out_valid``             out    1               Egress word valid
``tp_out_ready``             in     1               Egress word taken when valid and ready
``tck``                      in     1               TAP clock
``trst_n``                   in     1               TAP reset, active low
``tms``                      in     1               TAP mode select
``tdi``                      in     1               TAP data in
``tdo``                      out    1               TAP data out, changes on the falling edge of ``tck``
``tdo_en``                   out    1               High in Shift-DR and Shift-IR
``otp_req_valid``            out    1               OTP read request
``otp_req_ready``            in     1               OTP read request taken
``otp_req_addr``             out    11              OTP word address
``otp_rsp_valid``            in     1               OTP read data valid, in request order
``otp_rsp_data``             in     32              OTP read data
``scan_in[k]``               out    channels        Scan-in bits of core k
``scan_shift[k]``            out    1               Shift strobe of core k
``scan_capture[k]``          out    1               Capture strobe of core k
``scan_ce[k]``               out    channels        Per-channel clock enable of core k
``scan_out[k]``              in     channels        Scan-out bits of core k
``wsi[k]``                   out    1               WSP serial data to the wrapper of core k
``wso[k]``                   in     1               WSP serial data from the wrapper of core k
``wrstn[k]``                 out    1               WSP reset of the wrapper of core k, active low
``select_wir[k]``            out    1               WSP WIR select of core k
``shift_wr[k]``              out    1               WSP shift of core k
``capture_wr[k]``            out    1               WSP capture of core k
``update_wr[k]``             out    1               WSP update of core k
``func_req[m]``              in     struct          Functional request to macro m (``cpn_mem_req_t``)
``func_rdata[m]``            out    144             Functional read data of macro m
``bist_active[m]``           out    1               Macro m is under BIST, functional requests ignored
``raw_req[m]``               out    struct          Request to raw macro m (``cpn_raw_req_t``)
``raw_rdata[m]``             in     148             Read data of raw macro m
``ecc_event[m]``             in     struct          SECDED correctable error of macro m (``cpn_ecc_event_t``)
``repair_word[m]``           out    64              Voted repair word of macro m
``repair_ready``             out    1               Boot load has ended
``irq_unrepairable``         out    1               Interrupt, level
``irq_uncorrectable``        out    1               Interrupt, level
``irq_scrub_mismatch``       out    1               Interrupt, level
============================ ====== =============== ==================================================

Bits of a macro port above the macro's own width or address range are driven
to zero on outputs and ignored on inputs.

``cpn_top_flight``
~~~~~~~~~~~~~~~~~~

The flight top wraps the same core as the ground top. Packets arrive on an
AXI4-Stream slave, responses leave on an AXI4-Stream master, and the
registers are reached through an APB4 slave. There is no TAP. The ``clk``,
``rst_n``, OTP, scan, macro, interrupt and ``repair_ready`` ports are those
of the ground top, and the paths of the voted registers (Voted registers)
are the same below ``cpn_top_flight``.

The parameter ``CFG`` defaults to ``CPN_CFG_FLIGHT``, which has the sizes of
``CPN_CFG_DEFAULT`` with ``build`` set to ``BUILD_FLIGHT``. Elaboration stops
with an error when ``CFG.build`` is not ``BUILD_FLIGHT``.

============================ ====== ====== ==================================================
Port                         Dir    Width  Meaning
============================ ====== ====== ==================================================
``s_axis_tdata``             in     32     Ingress word
``s_axis_tkeep``             in     4      Byte qualifiers, must be all ones
``s_axis_tlast``             in     1      Last word of a packet
``s_axis_tvalid``            in     1      Ingress word valid
``s_axis_tready``            out    1      Ingress word taken when valid and ready
``m_axis_tdata``             out    32     Egress word
``m_axis_tkeep``             out    4      Always all ones
``m_axis_tlast``             out    1      Last word of a response packet
``m_axis_tvalid``            out    1      Egress word valid
``m_axis_tready``            in     1      Egress word taken when valid and ready
``psel``                     in     1      APB4 select
``penable``                  in     1      APB4 enable, high in the access phase
``pwrite``                   in     1      Write when high
``paddr``                    in     12     Byte address, bits 1:0 ignored
``pwdata``                   in     32     Write data
``pstrb``                    in     4      Write strobes, a write with any bit low is refused
``pprot``                    in     3      Not checked
``pready``                   out    1      Ends the access phase
``prdata``                   out    32     Read data, valid while ``pready`` is high
``pslverr``                  out    1      Access refused, valid while ``pready`` is high
============================ ====== ====== ==================================================

AXI4-Stream ports
^^^^^^^^^^^^^^^^^

A word moves on either stream at a rising edge of ``clk`` where TVALID and
TREADY are both high. The streams have no TSTRB, TID, TDEST or TUSER. Each
word carries its bytes as on the ground port, so ``s_axis_tdata`` bits 7:0
are the lowest byte and the first RS symbol of the word.

The slave takes packets exactly as the ground port does (Packets), and
every packet ends with TLAST on its last word: the CRC-32 word with RS off,
or the last parity word of the last codeword with RS on. The sender must
hold TVALID, TDATA, TKEEP and TLAST of a word until it is taken, and it can
leave gaps between any two words. ``s_axis_tready`` is driven from a register
and never depends on ``s_axis_tvalid`` in the same cycle. It falls only
while the framer cannot take words, for example with the packet buffer full,
so a sender that keeps TVALID high moves one word per cycle, across packet
boundaries too (Throughput). Short codewords are the exception. The RS
decoder takes codewords shorter than 2t + 2 words at one every
``max(W, 2t + 2)`` cycles (RS decoder latency and rates), so
``s_axis_tready`` also falls while short codewords follow each other, even
with the packet buffer nearly empty.

Every flight packet must carry RS. A packet that breaks a port rule is
dropped with the cause below, and the order of causes in ERROR decides
when a packet breaks several rules.

================================================ ========== ==================================================
Case                                             Cause      What happens to the words
================================================ ========== ==================================================
The header check fails                           HEADER     Discarded up to and including the next word with
                                                            TLAST. A word with TLAST where a header would
                                                            start is discarded the same way
``rs`` clear                                     RS_OFF     Body discarded up to the word with TLAST
TLAST before the last word the header gives      FRAMING    Packet ends at that word, the next word starts a
                                                            packet
No TLAST on the last word the header gives       FRAMING    Words after it discarded up to the word with
                                                            TLAST, not counted in the hunt count
A word of the packet with a TKEEP bit low        FRAMING    Packet dropped as usual at its end
================================================ ========== ==================================================

TKEEP is checked on every word. The words of a packet are counted here from
the first word after the previous TLAST up to the packet's own TLAST, header
words included, so a header word with a TKEEP bit low drops a packet whose
header check passes. A TKEEP fault is not carried past a reset or a word
taken while ``PORT_CTRL.ABORT`` is set. Responses to these packets are
described in Header failures, Packets dropped at the header and Last-word
marker.

The master sends every response packet with TLAST on its last word, and
``m_axis_tkeep`` is always all ones. Every response carries RS with the t of
``CTRL.RESP_T``. Once ``m_axis_tvalid`` is high it stays high, with
``m_axis_tdata`` and ``m_axis_tlast`` unchanged, until the word is taken. This
holds in every case, ``PORT_CTRL.ABORT`` included. ``m_axis_tready`` can be
low for any number of cycles. The response path then waits, and no response
word is lost unless ``ABORT`` is set (Port abort).

While ``ABORT`` is set, ``s_axis_tready`` is high from the second cycle after
the APB write that sets it, and every ingress word is discarded. Here the
write ends at the rising edge at which ``pready`` is high, and the first
cycle after the write is the cycle that follows that edge.

APB4 port
^^^^^^^^^

The APB4 port reaches the registers of Registers, TAP and mailbox. Every
access is one 32-bit word at the byte address ``paddr``. Bits 1:0 of
``paddr`` are ignored, so the register offset is ``paddr[11:2]``. ``pprot``
is not checked, and every access is carried out whatever its value.

The block takes the access at the rising edge that ends its setup phase and
passes it to the register file, which carries it out in the first cycle of
the access phase. A read returns the register value of that cycle, and a
write takes effect at the rising edge that ends that cycle, which is one edge
before the edge at which ``pready`` ends the access. Every access is carried
out exactly once, however many wait states it takes, and an access ends only
when ``pready`` is high. ``prdata`` and ``pslverr`` are valid in the cycle in
which ``pready`` is high.

==================================================== ============
Access                                               Wait states
==================================================== ============
Any register, including a refused access             1
``MBX_OUT_DATA`` read while ``LEVEL`` is not zero    2
==================================================== ============

No access waits for the repair bus. A write to ``REPAIR_SEL`` ends with one
wait state like any other write, and the READ that it starts runs on the
repair bus after it (Repair-register read). With ``repair_ready`` high, a
read of ``REPAIR_FLAGS`` whose access phase starts at least 8 + 2K cycles
after the cycle in which ``pready`` ended the ``REPAIR_SEL`` write sees
``DONE`` set, where K is the repair bus depth (Repair bus). The READ is
offered on the repair bus in the cycle in which ``pready`` is high, is
granted at most four cycles later, and ``DONE`` is set in the cycle after
its response, so the bound is exact when all four other sources of the
repair bus are served first.
Before ``repair_ready``, the READ waits for the end of the boot load.

An access ends with ``pslverr`` high in these cases:

* a write whose ``pstrb`` is not all ones, which changes no register and
  pushes nothing into the mailbox (a read ignores ``pstrb``),
* an address that is not in the register map, for a read or a write, which
  changes nothing and reads zero,
* a write to a read-only (RO) register, which changes nothing,
* every access that the register sections answer with an error: a ``CTRL``
  write with ``RESP_T`` out of range, a ``REPAIR_SEL`` write while ``BUSY``
  is set, the refused mailbox accesses (Mailbox) and an ``MBX_OUT_DATA`` read
  with ``LEVEL`` zero.

The APB4 port and the AXI4-Stream slave are independent sources. Where they
meet on one resource, the rules of the register and packet sections apply:
packets from the port and the mailbox are ordered only at packet
granularity, a ``CTRL`` write applies to responses that the response framer
starts after the write ends, and ``NET_OWNER`` and ``PORT_CTRL`` writes act as
those registers describe.

Resets of the flight top
^^^^^^^^^^^^^^^^^^^^^^^^

``rst_n`` is the only reset of the flight top, and every port, the APB4
port included, is in its domain. A reset therefore clears everything that
Clocks and resets lists, every register and both mailboxes. While ``rst_n``
is low and until the third rising edge after its release,
``s_axis_tready``, ``m_axis_tvalid`` and ``pready`` are low, so no port
takes or offers a transfer. The first ingress word can be taken at the
fourth rising edge after the release.

``rst_n`` clears ``pready``, ``prdata``, ``pslverr``, ``s_axis_tready`` and
``m_axis_tvalid`` asynchronously, in the cycle in which it falls. The APB4
master and both AXI4-Stream partners must therefore be reset by the same
``rst_n``, or treat a transfer whose ending edge is the first rising edge
after ``rst_n`` falls as not made.

Traffic that meets a reset is handled as follows:

* Ingress. Every packet not yet applied (After the verdict) is lost, with
  the words being received, and the sequence numbers restart at zero. After
  the release, the first word taken starts a packet.
  A sender that resumes in the middle of a packet fails the header check,
  so its words are discarded up to TLAST and counted, and ERROR HEADER is
  sent once a header passes.
* Egress. ``m_axis_tvalid`` falls as soon as ``rst_n`` is asserted. The rest
  of the response on offer and every response not yet sent are lost, so the
  receiver can see a response without its TLAST and must drop it. Response
  sequence numbers restart at zero.
* APB4. An access that has not ended when ``rst_n`` is asserted is neither
  lost nor carried out twice. ``pready`` stays low, and the reset undoes
  whatever its request had done, because every register returns to its
  reset value. A master that holds the access through the reset sees it
  carried out once after the release, on the registers as the reset left
  them. The block takes it at the third rising edge after the release, and
  it ends at the fifth. An ``MBX_OUT_DATA`` read finds the mailbox empty at
  that point and ends with ``pslverr``.

An access whose setup phase is the first, second or third cycle after the
release (the cycle that ends at the first, second or third rising edge after
it) also ends at the fifth rising edge after the release.

Packets
-------

Every packet, in both directions and through the mailbox, has the same form:
a two-word header, a payload of 0 to 1,024 words, and one CRC-32 word. The
header is always sent plain. With RS off, the payload and the CRC word follow
the header directly. With RS on, the body (payload and CRC word) is carried in
Reed-Solomon codewords as described below.

Header
~~~~~~

The header is 64 bits. Word 0 (bits 63:32 of ``cpn_hdr_t``) is sent first.

====== ======= ============ ==================================================
Word   Bits    Field        Meaning
====== ======= ============ ==================================================
0      31:24   sync         ``0xC5``
0      23:20   type         Packet type, see below
0      19      rs           Body carried in RS codewords
0      18:15   t_minus1     RS correction capability t minus one (t = 1 to 16)
0      14      ack_req      Ingress: send an ACK once applied. Egress: zero
0      13:11   reserved     Zero
0      10:0    length       Payload words, 0 to 1,024
1      31:16   seq          Sequence number
1      15:8    reserved     Zero
1      7:0     crc8         CRC-8 of the 56 bits above
====== ======= ============ ==================================================

The CRC-8 has the polynomial x^8 + x^2 + x + 1 (0x07), initial value zero, no
final inversion, and is computed most significant bit first over word 0 bit
31 down to word 1 bit 8. The header check passes when the sync byte, both
reserved fields and the CRC-8 are right. ``t_minus1`` is meaningful only with
``rs`` set. It must be sent as zero otherwise and is ignored on ingress.

======= ================ ======== ==============================
Code    Type             Dir      Payload
======= ================ ======== ==============================
0x1     STREAM           ingress  Scan bit stream
0x2     CONFIG           ingress  Network configuration
0x3     REPAIR           ingress  Repair words
0x4     MBIST            ingress  MBIST command and program
0x5     CONTROL          ingress  Status request, sticky-fail clear, LBIST result read
0x6     LBIST            ingress  Logic BIST run command
0x8     ACK              egress   Applied packet
0x9     ERROR            egress   Dropped or refused packet
0xA     STATUS           egress   Status
0xB     FAIL_LOG         egress   Scan failure log of one pattern
0xC     MBIST_RESULT     egress   MBIST outcome
0xD     LBIST_RESULT     egress   Logic BIST outcome of every host of a run
======= ================ ======== ==============================

Payload bit i is bit ``i mod 32`` of payload word ``i / 32``.

CRC-32
~~~~~~

The CRC-32 word is the IEEE 802.3 CRC (the value of zlib's ``crc32``) over
the bytes of the two header words and every payload word, each word taken
lowest byte first. It is computed on the plain words, before RS encoding and
after RS decoding.

Reed-Solomon framing
~~~~~~~~~~~~~~~~~~~~

The code is over GF(2^8) with primitive polynomial 0x11D, generator 2 and
first consecutive root 0, as in reedsolo and galois. With correction
capability t, a codeword carries up to ``D(t) = floor((255 - 2t) / 4)`` data
words and 2t parity symbols. The body (length + 1 words) is cut into
codewords of D(t) words, the last one shorter, and every codeword is sent as
its data words followed by its parity words. Each word carries four symbols,
lowest byte first. The first symbol sent is the coefficient of the highest
power, so a codeword is exactly the systematic codeword that reedsolo returns
for the data bytes in the order they are sent. With odd t the 2t parity
symbols are followed by two zero padding symbols to complete the last parity
word. Padding symbols are not part of the codeword and are ignored on
ingress.

A codeword of d data words therefore occupies ``d + ceil(2t / 4)`` port
words. At t = 16, D = 55 and a full codeword takes 63 port words. At t = 1,
D = 63 and a full codeword takes 64 port words. A codeword never spans two
packets. Up to t symbol errors per codeword are corrected. A codeword with
more errors is normally detected as uncorrectable, and the packet is dropped.

RS decoder latency and rates
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The decoder (``cpn_rs_dec``, used by the framer and the repair loader) takes
one word of four symbols per cycle. It computes the 2t syndromes while the
codeword arrives, solves the key equation in 2t cycles, and then runs the
Chien search and the Forney correction over the whole codeword at one word
per cycle, reading the data words back from its delay buffer. Up to three
codewords are in flight, one in each of these stages, and they leave in the
order in which they arrived. Only the data words are delivered, and the
output cannot be stalled.

In the table, W is the length of the codeword in words, ``d + ceil(2t / 4)``.

===================================== ==========================================
Item                                  Value
===================================== ==========================================
Last data word and status out         2t + W + 6 cycles after the cycle in which
                                      the last parity word is taken, when the
                                      decoder holds no other codeword (101
                                      cycles at t = 16, d = 55)
Full-length codewords, any mix of t   one word per cycle, ``in_ready`` stays high
Shorter codewords of one t            one codeword every ``max(W, 2t + 2)``
                                      cycles
===================================== ==========================================

Data words other than the last leave as soon as they are corrected. The last
data word of a codeword waits until the parity symbols have been searched, so
the output valid is low for ``ceil(2t / 4)`` cycles before it. The status of
a codeword (uncorrectable flag and number of symbols corrected) comes with its
last data word.

``in_ready`` is low while the reset is asserted and in the first cycle after
its release. Once the first word of a codeword has been taken, ``in_ready``
stays high up to its last parity word. It can be low only when the next
codeword's first word is offered while the syndromes of the codeword before
still wait for the solver, which is still busy with an earlier codeword. This
happens only with short codewords sent back to back.

The decoder finds the error locator of degree L and counts its roots at the
symbol positions of the shortened codeword (n = 4d + 2t symbols). The
codeword is flagged uncorrectable when L > t or when the number of roots
differs from L, so a root outside the shortened codeword, or a repeated root,
flags it too. Errors in the two padding symbols of odd t are ignored and are
not counted. A correctable codeword reports the number of symbols corrected,
parity symbols included. An uncorrectable codeword reports zero corrections,
and its data words carry no guarantee.

Link rules
----------

Sources and sequence numbers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

There are two packet sources, the ingress port and the mailbox. Each has its
own expected sequence number, zero after ``rst_n``. A packet is accepted when
all of the following hold:

* its header check passes,
* its type is an ingress type and its length is within the limit of its source
  (1,024 words from the port, 256 port words in all from the mailbox),
* RS is set in the flight build,
* in the flight build, TLAST falls on the packet's last word and TKEEP is all
  ones on every word,
* every codeword is correctable,
* its CRC-32 matches,
* its sequence number equals the source's expected sequence number.

The sequence number is compared at the verdict, in packet order, with the
expected number that only accepted packets advance. A packet that follows a
dropped one is therefore dropped too, even when it is clean. Every dropped
packet whose header check passed is answered with ERROR to its source. The
sender resends from the expected number carried in the ERROR (go-back-N), so
the packets of one source are applied exactly once and in order.

Packets from the two sources are taken at packet boundaries, and their order
with respect to each other is free. When both offer a packet, they are served
in turn. A port packet that has started holds the framer until its last word,
so a port sender that stops in the middle of a packet also holds the mailbox
(see Port abort under Registers, TAP and mailbox). On the ground port a
header word 0, or a hunt after a header failure, holds the framer as well,
until a header passes and its packet ends, or until ``PORT_CTRL.ABORT`` is
set.

Header failures
~~~~~~~~~~~~~~~

The header check is made on each pair of words where a header can start. In
the ground build, a port pair that fails is not dropped whole. The framer
discards its first word and checks the next pair, so it hunts word by word
until a header passes. From the mailbox, and from the port in the flight
build, the packet with the failing header is discarded up to its last word
(the last word written to the mailbox before the offer, or the word with
TLAST). A mailbox packet of a single word is treated the same way.

The words discarded are counted per source, saturating at 0xFFFF. When a
header of that source passes, the count is kept with its packet and restarts
from zero. ERROR HEADER carrying the count is sent to the source when that
packet reaches the verdict stage, so it follows the verdicts of the packets
ahead of that packet and precedes the packet's own verdict. ``ERR_HEADER``
counts each run of discarded words once, at its first failing check. A run
lasts until a header of that source passes, so failing packets in a row from
the mailbox or the flight port count once. Setting ``PORT_CTRL.ABORT`` ends a
run of the port as well, whether a hunt or a discard, and no ERROR is sent for
the port words discarded before it, even where a discard had already reached
its last word. Their count restarts from zero, and the run stays counted in
``ERR_HEADER``.

Packets dropped at the header
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A packet whose header passes but whose length, type or RS flag is wrong
(causes LENGTH, TYPE and RS_OFF) is dropped without being decoded. Its body
is skipped: on the ground port by the length in its header, counting the
parity words of every codeword when ``rs`` is set, and from the mailbox or
the flight port up to its last word. The ERROR is formed at its verdict, in
packet order, like that of any other packet.

The mailbox limit of 256 port words counts the header, the payload, the CRC
word and every parity word. With RS off, the longest mailbox payload is 253
words. With RS on at t = 16, it is 219 words.

Last-word marker
~~~~~~~~~~~~~~~~

A packet from the mailbox ends with the last word written to the mailbox
before the offer, and a packet on the flight port ends with the word that has
TLAST. Both act as a marker on the packet's last word. When the marker arrives before the last word that
the header describes, the packet is dropped with the cause FRAMING and the
next word is taken as the start of a packet. When the last word described by
the header has no marker, the packet is dropped with the cause FRAMING and
the words up to the marker are discarded without being counted as hunted
words. In the flight build, a word with TKEEP not all ones drops its packet
with the cause FRAMING.

After the verdict
~~~~~~~~~~~~~~~~~

An accepted packet is never dropped. It is applied, it waits, or it is
refused, in the order in which packets of both sources were accepted.

* REPAIR and MBIST packets wait until the boot load has ended
  (``repair_ready``).
* An MBIST packet waits until every engine it needs is idle. An MBIST packet
  that loads a March program waits until every engine and analyzer is idle.
* CONTROL waits until the scan network has drained, so a status request or a
  sticky-fail clear sees every compare of the scan data accepted before it.
* A CONFIG or LBIST that arrives while a pattern is partly sent is refused.
* A STREAM that arrives while no host is active is refused.
* STREAM, CONFIG and LBIST from the source that does not own the network
  (register ``NET_OWNER``) are refused.
* An LBIST whose payload breaks a rule of LBIST under Ingress payloads is
  refused.
* While a logic BIST run is in progress (``STATUS.LBIST_RUN``), STREAM,
  CONFIG and LBIST are refused, and so is a CONTROL that clears the sticky
  fails or reads the LBIST results. A CONTROL status request is answered at
  once, without waiting for the network to drain. REPAIR and MBIST go ahead as
  usual. Every refusal of one of these packets judged during a run has the
  ``BUSY`` bit set in its ERROR, also when the packet breaks another rule as
  well. No other refusal sets it, so an MBIST refused for its length during a
  run has ``BUSY`` clear.
* During a run ``STATUS.NET_DRAINED`` can be set while hosts still run, once
  no word is left in the chain. ``STATUS.LBIST_RUN`` tells whether the run has
  ended.

While a packet waits, every packet behind it waits too. A refused packet is
answered with ERROR and the cause REFUSED. It is not a request to go back, and
the packets behind it are applied as usual. An MBIST run or a repair write
proceeds while later scan packets flow, so the responses of the two kinds can
leave in either order.

ACK
~~~

A packet with ``ack_req`` set is answered with ACK once it is applied: a
STREAM once its last word has entered the network, a CONFIG or LBIST once
its records have entered the network, a REPAIR once every write has been granted on the
repair bus, an MBIST once its run has started, and a CONTROL once its status
has been read or its clear carried out. A REPAIR packet with a skipped entry
is answered with ACK even when ``ack_req`` is clear.

Link protocol model
~~~~~~~~~~~~~~~~~~~

The sequence, commit and resend rules are checked by a Murphi model that
``make model`` runs in about two minutes. One source sends three packets with
a window of two. The wire can corrupt a body (an RS or CRC failure) or a
header (the framer hunts, and ERROR HEADER is sent at the verdict stage, ahead
of the verdict of the packet that resynchronized it, as in Header failures).
Up to two packets sit between the header check and the verdict. The verdict
compares the sequence number with the committed expected number, and the
packet buffer commits or rolls back. The dispatcher applies or refuses each
committed packet. Responses of the verdict (ERROR) and of the dispatcher (ACK,
ERROR REFUSED) can overtake each other, and any response can be lost. The
model checks that every packet is applied or refused exactly once and in
order, that the host never counts a packet as accepted before the framer has
accepted it, that the host can explain every response it gets, and that no
state is a deadlock.

The model fixes these host rules, which a host must follow:

* ACK and ERROR REFUSED acknowledge their packet and every packet before it.
  They never make the host go back.
* Every other ERROR acknowledges every packet before its expected number. The
  host resends from that number if it is the oldest packet not yet
  acknowledged and the host has sent past it, and otherwise ignores it as
  stale.
* A timeout may resend from the oldest packet not yet acknowledged at any
  time. The copies it creates are dropped with the cause SEQ.

It also relies on two properties of the framer: the verdict stage reads and
advances the expected number in the same cycle, one packet at a time, and it
waits rather than drop a packet when its response queue or the buffer is
full. The model leaves out the mailbox as a second source (each source has its
own expected number, and the two share only the verdict stage), wrap of the
16-bit sequence number (a host compares numbers modulo 2^16 and keeps far
fewer than 2^15 packets unacknowledged), ``ack_req`` clear (covered by lost
ACKs), packet contents and lengths, decoder and dispatcher timing (every delay
is an interleaving), and ``PORT_CTRL.ABORT``.

Ingress payloads
----------------

STREAM
~~~~~~

The payload is a piece of the scan bit stream, described in Scan network. The
stream continues across STREAM packets, so a pattern can start in one packet
and end in another. A STREAM payload of zero words does nothing to the
network. It is refused like any other STREAM while no host is active, and
applied otherwise.

CONFIG
~~~~~~

======== ======= ================ =========================================
Word     Bits    Field            Meaning
======== ======= ================ =========================================
0        15:0    frames_minus1    P - 1, frames per pattern (1 to 65,536)
0        31      clear_others     Nodes not named become inactive
1        12:0    frame_bits       F, bits per frame (B to 6,144)
2+3j     5:0     node             Node index of record j
2+3j     8       active           Node takes part in patterns
2+3j     9       compare          Slot carries expect and mask bits
2+3j     14:10   channels_minus1  w - 1, active channels (1 to 32)
2+3j     28:16   slot_offset      o, first bit of the slot in each frame
3+3j     15:0    length_minus1    L - 1, longest chain of the core
3+3j     19:16   capture_minus1   C - 1, capture window in cycles
3+3j     20      compressed       Slot carries decompressor inputs (Test compression)
3+3j     22:21   inputs_log2      log2 d, decompressor inputs 1, 2, 4 or 8
3+3j     27:24   instruction      Wrapper instruction of the node (Core wrappers)
4+3j     31:0    capture_ce_mask  Channels clocked during capture
======== ======= ================ =========================================

Unlisted bits are zero. A CONFIG of two words changes F and P, and with
``clear_others`` set it also makes every node inactive. The new
configuration takes effect between the same two patterns at every node.

LBIST
~~~~~

An LBIST packet starts a logic BIST run (Logic BIST under Scan network) at
the hosts named in its host map. The payload is a global record of three
words followed by one record of three words for every host in the map, in
ascending host order.

======== ======= ================ =========================================
Word     Bits    Field            Meaning
======== ======= ================ =========================================
0        15:0    patterns         N, patterns of the run (1 to 65,535)
1        31:0    map_lo           Bit k names host k, hosts 31 to 0
2        31:0    map_hi           Bit k names host 32 + k, hosts 63 to 32
3+3j     31:0    seed             PRPG seed of the j-th named host
4+3j     31:0    misr_mask        Channels that enter its MISR
5+3j     31:0    expected         Its expected signature
======== ======= ================ =========================================

Unlisted bits of word 0 are ignored. The packet is refused (ERROR REFUSED)
when any of the following holds, and a refused LBIST changes no host, no
kept result and no sticky fail:

* N is zero,
* the map is empty,
* the map names a host at or above ``num_nodes``, or a host that is not
  active under the latest CONFIG the network has taken,
* a seed is zero,
* the length is not 3 + 3 H, where H is the number of hosts in the map,
* it comes from the source that does not own the network,
* a pattern is partly sent,
* a logic BIST run is in progress.

At 64 hosts the payload is 195 words, so an LBIST for every host fits the
mailbox at every t.

REPAIR
~~~~~~

The payload is a list of entries of three words. Word 0 bits 8:0 hold the
macro index, word 1 holds bits 31:0 and word 2 bits 63:32 of the repair word.
Each entry is written with the WRITE operation, in order. An entry for a macro
index at or above ``num_macros`` is skipped. The payload length must be a
multiple of three, or the packet is dropped with the cause LENGTH.

MBIST
~~~~~

The MBIST command and program are specified in MBIST and redundancy analysis.

CONTROL
~~~~~~~

Word 0 bit 0 requests a STATUS response. Bit 1 clears every host's sticky
fail. Bit 2 sends the kept logic BIST results again as an LBIST_RESULT to the
source of the CONTROL (LBIST_RESULT under Scan network). With several bits
set, the status is taken before the clear. The payload is one word. Words
after the first are ignored, and a CONTROL with no payload does nothing but
send its ACK. When a STATUS and an ACK are both due, the STATUS is sent
first.

During a logic BIST run a CONTROL with neither bit 1 nor bit 2 set is carried
out at once, without waiting for the network to drain. One with bit 1 or
bit 2 set is refused with ERROR REFUSED and ``BUSY`` set, and neither clears
nor reads. Its STATUS, if bit 0 is also set, is still sent,
ahead of the ERROR.

Egress payloads
---------------

Responses use the same header, CRC-32 and RS framing as ingress packets. Each
destination (port, mailbox) has its own response sequence number, zero after
reset and advanced by every response packet started there. A response that
is discarded or cut short by ``PORT_CTRL.ABORT`` (Port abort), or dropped by
a full mailbox, also uses its number, so you can see the gap. In the ground
build, response RS and its t come from register ``CTRL``. In the flight build,
responses are always RS-coded with the t in ``CTRL``.

ACK, ERROR and STATUS go to the source of their packet. FAIL_LOG,
MBIST_RESULT and the LBIST_RESULT at the end of a run go to the destination
in register ``CTRL``. The LBIST_RESULT of a CONTROL result read goes to the
source of the CONTROL. Responses are merged
at packet granularity. ACK and STATUS of STREAM, CONFIG, LBIST and CONTROL
packets and ERROR REFUSED keep the order in which their packets were
accepted. The ACK of a REPAIR is sent when its writes have been granted and
the ACK of an MBIST when its run starts, so these keep their own order but
can leave after the ACK or STATUS of a later packet. An ERROR for a dropped packet is sent at
the verdict, so it can leave ahead of the ACK of an earlier packet that is still
waiting. FAIL_LOG packets leave in pattern order, and MBIST_RESULT packets
leave in the order the runs ended. An LBIST_RESULT leaves after the FAIL_LOG
packets named in LBIST_RESULT under Scan network. Otherwise the order between
these classes is free, so an LBIST_RESULT can leave before or after the ACK
and STATUS of the CONTROL that asked for it.

ACK
~~~

===== ======= =================================================
Word  Bits    Field
===== ======= =================================================
0     15:0    Sequence number of the applied packet
0     19:16   Its type
0     20      Its source (0 port, 1 mailbox)
1     15:0    REPAIR: entries written. Other types: zero
1     31:16   REPAIR: entries skipped. Other types: zero
===== ======= =================================================

ERROR
~~~~~

===== ======= =================================================
Word  Bits    Field
===== ======= =================================================
0     15:0    Sequence number of the packet (zero for HEADER)
0     31:16   Expected sequence number of its source, see below
1     3:0     Cause
1     7:4     Type of the packet (zero for HEADER)
1     8       Source (0 port, 1 mailbox)
1     9       ``BUSY``: REFUSED because a logic BIST run is in progress
1     31:16   HEADER: words discarded while hunting, saturating
===== ======= =================================================

====== ========= ===============================================
Code   Cause     Meaning
====== ========= ===============================================
0x1    HEADER    A header check failed, reported when a later header passes
0x2    LENGTH    Length over the source's limit, or REPAIR not a multiple of three
0x3    TYPE      Not an ingress type
0x4    SEQ       Clean packet with the wrong sequence number
0x5    CRC       CRC-32 mismatch
0x6    RS        Uncorrectable codeword
0x7    RS_OFF    RS clear in the flight build
0x8    FRAMING   Last-word marker misplaced, or TKEEP wrong (flight)
0x9    REFUSED   Accepted but refused, see After the verdict
0xA    ABORTED   Unfinished port packet dropped by ``PORT_CTRL``
====== ========= ===============================================

When a packet has more than one fault, the cause is the first in this order:
HEADER, LENGTH, TYPE, RS_OFF, ABORTED, FRAMING, RS, CRC, SEQ.

The expected sequence number is the one of the packet's source when the ERROR
is formed. For HEADER it is the expected number of the port (or the mailbox)
after the verdicts of the packets ahead of the one whose header passed (Header
failures). For a dropped packet it is taken at its verdict, and the number is
the one the sender must resend from. For REFUSED it is taken when the packet
is refused, and it can be ahead of the packet's own number plus one, because
packets behind it may already have been accepted. For ABORTED it is taken when
the ERROR is sent, after ``PORT_CTRL.ABORT`` is cleared.

STATUS
~~~~~~

===== =================================================
Word  Field
===== =================================================
0     Sticky fail of hosts 31 to 0
1     Sticky fail of hosts 63 to 32
2     Register ``STATUS``
3     Port and mailbox expected sequence numbers (bits 15:0, 31:16)
===== =================================================

FAIL_LOG, MBIST_RESULT and LBIST_RESULT
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

FAIL_LOG and LBIST_RESULT are specified under Scan network. MBIST_RESULT is
specified in MBIST and redundancy analysis.

Errors
------

================================================== ==========================================
Case                                               Outcome
================================================== ==========================================
Header check fails                                 Ground port: hunt word by word for the next good header. Mailbox and flight port: discard to the last word. Counted in ``ERR_HEADER``. ERROR HEADER once a header passes
Length, type, RS off, framing                      Packet dropped, ERROR
Uncorrectable codeword or CRC failure              Packet dropped, ERROR, ``irq_uncorrectable``
Wrong sequence number                              Packet dropped, ERROR SEQ with the expected number
CONFIG mid-pattern, STREAM with no active host,     Refused after the verdict, ERROR REFUSED
STREAM or CONFIG from a source not owning the net
LBIST mid-pattern, from a source not owning the    Refused after the verdict, ERROR REFUSED
net, or breaking a rule of its payload
STREAM, CONFIG, LBIST, sticky-fail clear or LBIST  Refused, ERROR REFUSED with ``BUSY``
result read during a logic BIST run
Owner change during a logic BIST run, or before    Run ends at every host not yet done, no compare,
its start marker                                   LBIST_RESULT marks those hosts aborted
MBIST packet whose length does not match its       Refused after the verdict, ERROR REFUSED
command
MBIST with its engines busy, MBIST or REPAIR       Waits
during the boot load
REPAIR entry for a macro that does not exist       Entry skipped, counted in the ACK
Compressed host with I_k + L_k greater than P       Configuration error, outcome in Test compression
CONFIG with an unlisted instruction, a test        Refused after the verdict, ERROR REFUSED, no
instruction with C_k = 1, or a serial instruction  node changes (Core wrappers)
with w_k other than 1 or compression on
LBIST naming a host under a serial instruction     Refused after the verdict, ERROR REFUSED
WIR readback differs from the instruction last     New instruction loaded, host's sticky
loaded                                             wrapper-error flag set, ``STATUS.WRAPPER_ERROR``
Failure log full                                   Entries counted, not logged
================================================== ==========================================

A dropped or refused packet changes no configuration, repair register or
chain.

Throughput
----------

The ingress port takes one word per cycle with packets back to back, and the
framer, packet buffer and dispatcher add no idle cycle between packets. The
packet buffer holds 2,048 payload words. When it is full, ``tp_in_ready``
(``s_axis_tready``) is held low and nothing is dropped. With RS on, ready
also falls while codewords shorter than 2t + 2 words follow each other,
because the decoder takes them at one every ``max(W, 2t + 2)`` cycles. A
stream of CONTROL packets at t = 16, each with a 10-word codeword, therefore
moves about 12 port words in 34 cycles.

Ready can also fall at a header while the verdict stage is behind. The
verdict stage keeps at most 15 decoded body words queued, counting the header
cycles that packets still waiting in it owe, and it takes a new header only
while that header's own cycles fit as well. This holds back only runs of very
short packets that meet a codeword still in the decoder, and streams of
4 KiB packets do not meet it.

A word moves on either port in a cycle where valid and ready are both high at
the rising edge of ``clk``. The egress port keeps its data stable and its
valid high from the cycle valid rises until the word is taken, also across a
port abort. Ingress ready can fall at any time, and the sender can lower
valid between any two words, also in the middle of a packet, in which case
the framer waits for the rest.

Scan network
------------

The scan network is a daisy chain of nodes, one per core, fed by a root at its
head. The root turns STREAM payload into words of B bits (``bus_width``) and
sends them down the chain together with the configuration records of CONFIG
packets and a capture marker after every pattern. Each node registers the bus
once, so a word reaches node k (counted from 0) k + 1 cycles after it leaves
the root, whether the node is active or not. There is no flow control inside
the chain. The scan host of each active node takes its own bits from every
frame, drives its core's scan ports, and compares scan-out with the expected
values. A response merger at the tail collects the failure logs of every
pattern and sends them as FAIL_LOG packets. Each host can also run logic BIST
on its core (Logic BIST), and the merger reports every run in one
LBIST_RESULT packet.

Frames and slots
~~~~~~~~~~~~~~~~

Scan data travels in frames of F bits (``frame_bits``). A frame holds one
shift for every active host. Active host k owns the slot of bits
[o_k, o_k + s_k) of every frame, where o_k is its ``slot_offset``. With
compare off the slot holds w_k scan-in bits (s_k = w_k). With compare on it
also holds w_k expect bits and w_k mask bits (s_k = 3 w_k). Inside the slot,
for channel c from 0 to w_k - 1:

================ ===================== ============================================
Slot bit         Meaning               Used as
================ ===================== ============================================
c                scan-in of channel c  ``scan_in[k][c]`` at this shift
w_k + c          expect of channel c   value expected on ``scan_out[k][c]``
2 w_k + c        mask of channel c     1 compares channel c, 0 ignores it
================ ===================== ============================================

A compressed host has a slot of its own layout, given in Test compression.

Frame bit i of a frame is the pattern's bit ``f * F + i``, where f is the frame
number within the pattern, and a pattern's bit 0 is bit 0 of a payload word.
Slots of different hosts may overlap, in which case each host reads the same
bits. Bits of a frame that lie in no slot are ignored.

Patterns
~~~~~~~~

A pattern is P frames (``frames_minus1`` + 1), so P x F bits, packed back to
back from bit 0 of a payload word. The bits after the last frame up to the
next payload word boundary are padding and are ignored, and the next pattern
starts with the next payload word. A pattern therefore occupies
``ceil(P * F / 32)`` payload words, and it may start and end anywhere in
a STREAM packet and span several packets.

Host k shifts on the last L_k frames of every pattern (``length_minus1`` + 1)
and ignores the first P - L_k. A compressed host also uses I_k warm-up
frames before them (Test compression). Its shifts are numbered by the shift index
j = 0 to L_k - 1, so shift j uses frame ``P - L_k + j``. A chain of L_k bits
is therefore loaded completely by every pattern, and cores with chains of
different lengths share one pattern. L_k greater than P is a configuration
error. The host then shifts on every frame of the pattern, and the shifts
carry the indices L_k - P to L_k - 1.

Patterns are numbered from 0 after ``rst_n``. A pattern's number is the count
of capture markers sent before it, modulo 2^16.

Scan ports
~~~~~~~~~~

A host drives its core's ports from registers. Bits at and above
``channels`` are always zero.

=================== ==========================================================
Port                Value
=================== ==========================================================
``scan_shift[k]``   High for exactly one cycle per shift
``scan_in[k]``      Loaded in the shift cycle with scan-in bits 0 to w_k - 1 of
                    the frame, or the decompressor's channels 0 to w_k - 1
                    for a compressed host, zero above w_k. Holds its value between shifts
                    (zero after reset)
``scan_capture[k]`` High for the C_k cycles of the capture window
``scan_ce[k]``      Bits 0 to w_k - 1 high in a shift cycle, ``capture_ce_mask``
                    during the capture window, zero otherwise
``scan_out[k]``     Sampled at the rising edge that ends every shift cycle
=================== ==========================================================

A core is expected to shift on the rising edge that ends a cycle in which
``scan_shift`` is high, and to show during that cycle the bit it shifts out.
A host shifts at most once per cycle, so shifts of consecutive frames can
fall in consecutive cycles.

After the last frame of a pattern, the root sends a capture marker. Every
host that is active under the configuration the pattern ran with opens its
capture window for C_k cycles (``capture_minus1`` + 1, 1 to 16), with
``scan_capture`` high and ``scan_ce`` equal to ``capture_ce_mask``. The window
opens at least one cycle after the host's last shift of the pattern, and a
host never shifts while its window is open. An inactive host never shifts or
captures.

If you model the network cycle by cycle, use the following latencies. The
root sends at most one word per cycle, and it sends a word in every cycle
while payload is available and nothing holds it (see Pattern flow). When a
word leaves the root in cycle t, node k holds it in cycle t + k + 1. If the
word completes host k's slot of a frame in the host's shift range, the shift
cycle of host k is t + k + 3. If the word is the capture marker, host k's
window covers cycles t + k + 3 to t + k + 2 + C_k, or the cycles given in
Core wrappers under a test instruction.

Compare and failure log
~~~~~~~~~~~~~~~~~~~~~~~

With compare on, the value that shift j takes out of the core (``scan_out``
in the shift cycle) is compared with the expect bits of the frame of shift j.
Channel c mismatches when its mask bit is 1 and the sampled bit differs from
its expect bit. Channels at and above w_k are never compared. The masked
XOR vector of a shift has bit c set for every mismatching channel. A shift
with at least one mismatching channel is a failing shift. A core with
compare off produces no failing shifts.

A failing shift sets the host's sticky fail, which stays set until a
sticky-fail clear (CONTROL bit 1). A failing shift logged in the cycle the
clear reaches the host keeps the fail set. Each host logs the first ``log_depth``
failing shifts of every pattern, in shift order, each with its shift index,
its first failing channel (the lowest set bit of the XOR vector) and the
XOR vector. Failing shifts past ``log_depth`` are only counted, and the count
saturates at 65,535. Each host holds the logs of two patterns, and the
merger reads them once the pattern's last compare is done.

Configuration
~~~~~~~~~~~~~

The root takes a CONFIG (payload in CONFIG under Ingress payloads) only
between patterns, because a CONFIG that arrives while a pattern is partly sent
is refused. It sends one record per node record down the chain, followed by
an end-of-configuration marker. Every node keeps the last record of the
CONFIG that names it and switches to it when the end marker passes it. Nodes
that are not named switch to inactive at the same point if
``clear_others`` is set, and otherwise keep their configuration. The new F
and P take effect with the next pattern. The new configuration therefore
applies from the first frame of the next pattern at every node, and a
pattern always runs under one configuration.

The following rules also apply:

* A record whose node index is at or above ``num_nodes`` is ignored.
* When a CONFIG names a node twice, the later record wins.
* ``clear_others`` applies also to a CONFIG without records, so a two-word
  CONFIG with ``clear_others`` set leaves every node inactive.
* Words of an incomplete trailing record are ignored. A CONFIG shorter than
  two words changes nothing.
* F below B is taken as B.

After ``rst_n``, every node is inactive with instruction WS_BYPASS, P is 1, F is B, the next pattern
number is 0, and every log and sticky fail is clear.

The following configurations are errors. They cannot corrupt another host or
hang the network, and the outcome for the host concerned is as stated.

============================ ==================================================
Error                        Outcome at host k
============================ ==================================================
o_k + s_k greater than F     Never shifts or compares, still captures
L_k greater than P           Shifts on every frame, indices L_k - P to L_k - 1
I_k + L_k greater than P     Compressed host: uses every frame, as if the
                             pattern began with I_k + L_k - P more frames of
                             zero inputs (Test compression)
w_k greater than channels    Channels at and above ``channels`` are neither
                             driven nor compared
============================ ==================================================

Pattern flow
~~~~~~~~~~~~

After the last word of a pattern, the root drops the padding, sends the
capture marker and then sends nothing, configuration records included, for
G = max C_k + K cycles, where the maximum is over the hosts active under the
configuration the pattern ran with and K = 4 (``CAPTURE_MARGIN``). A pattern
that a host runs under a test instruction has N - 1 more cycles of gap (Core
wrappers). The next
word leaves the root no earlier than G + 1 cycles after the marker, so every
capture window has closed before any host sees a word of the next pattern or
configuration.

The root starts pattern n only when the merger has finished reading the logs
of pattern n - 2, because each host holds two patterns' logs. When the
egress port or the mailbox applies backpressure, the merger stops, pattern
n + 2 waits at the root, and the root stops taking STREAM and CONFIG words.
Nothing is dropped.

The root queues up to four payload words or records ahead of the chain and
stops taking words when the queue is full. It also takes nothing for at least
three cycles after the last word of a CONFIG, while it works out the new
pattern size and gap. At full rate the chain carries one bus word per cycle,
so the root takes one payload word per cycle at B = 32, one every two cycles
at B = 16 and one every four cycles at B = 8. Each pattern adds one cycle for
its marker and G cycles of gap.

Network status
~~~~~~~~~~~~~~

The dispatcher uses three status signals of the network to decide when a
packet is refused or must wait (see After the verdict). They are registered.
``net_partial`` and ``net_any_active`` change only at the edge where the root
takes a payload word, and ``net_drained`` falls at that edge. An abort also
clears ``net_partial`` and lowers ``net_drained`` at the edge where the root
takes it (see Pattern abort).

=================== ==========================================================
Signal              High when
=================== ==========================================================
``net_partial``     The root has taken some but not all payload words of a
                    pattern (``ceil(P * F / 32)`` words per pattern)
``net_any_active``  Some node is active under the latest CONFIG the root
                    has taken, counted from the edge of the CONFIG's last word
``net_drained``     The root holds no word, its last word has passed the last
                    node, and every host has logged its compares
``net_lbist_run``   A logic BIST run is in progress (Run in progress)
=================== ==========================================================

``net_drained`` rises no earlier than the (N + 9)th rising edge of ``clk``
after the edge at which the root takes its last payload word or an abort,
where N is ``num_nodes``. This holds also when the stream stops in the middle
of a pattern.

FAIL_LOG
~~~~~~~~

A pattern in which some host has a failing shift produces one or more
FAIL_LOG packets. A pattern without a failing shift produces none. FAIL_LOG
packets go to the destination in register ``CTRL`` as it stands when the
merger starts the pattern's log, and they leave in pattern order, with the
packets of one pattern one after another.

Every packet starts with a pattern word, followed by host records in
ascending host order. A host record is a host word followed by two words for
each logged failing shift, in shift order. Only hosts with a failing shift in
the pattern have a record.

======================= ======= ===========================================
Word                    Bits    Field
======================= ======= ===========================================
Pattern word            15:0    Pattern number
Pattern word            16      Last packet of this pattern
Host word               5:0     Host index
Host word               12:8    Entries logged (1 to ``log_depth``)
Host word               31:16   Failing shifts not logged, saturating at
                                65,535
Entry word a            15:0    Shift index j
Entry word a            20:16   First failing channel, or output when compacted
Entry word a            21      Compacted: entry of a compressed host
Entry word b            31:0    Masked XOR vector, or for a compacted entry
                                the output XOR vector in 7:0 and the mask
                                bits in 15:8 (Test compression)
======================= ======= ===========================================

Bits not listed are zero. A packet holds at most 1,024 payload words when it
goes to the port and 192 when it goes to the mailbox. A pattern's log is
split only between host records: a packet takes records in host order for
as long as the next whole record fits, and the next packet starts with its
own pattern word and that record. Only the last packet of the pattern has
bit 16 of its pattern word set.

Pattern abort
~~~~~~~~~~~~~

Every change of ``NET_OWNER``, including one that a later write reverses,
takes effect in the dispatcher between packets. If a pattern is partly sent at
that moment (``net_partial`` high), or a logic BIST run is in progress
(``net_lbist_run`` high), the dispatcher aborts it with a one-cycle pulse of
``abort_pattern``, in a cycle in which it offers the network no packet word.
Without the abort, the new owner's first STREAM would be taken as the rest of
the old owner's pattern, and every bit would land on the wrong shift. With it,
the new owner's first STREAM starts a new pattern under the configuration in
force.

The root takes the abort at the rising edge that ends the pulse, and
``net_partial`` falls at that edge. An abort while ``net_partial`` and
``net_lbist_run`` are both low has no effect. Logic BIST (Abort) says what an
abort does to a run. Payload words that the root has already taken are not dropped.
They go down the chain ahead of the abort and are shifted as usual, so the
abort waits behind the last words of the last packet. The root then sends
an abort marker, which every node passes on like a capture marker, and sends
nothing for K cycles after it (K = 4, as in Pattern flow). If the root's queue
is full when it takes the abort, it takes no word until the abort is queued.

When the abort marker passes a host, the host abandons the pattern:

* it makes no further shift of the pattern and opens no capture window,
* a failing shift made before the abort sets the sticky fail as usual, but
  its log entry is discarded, and the aborted pattern produces no FAIL_LOG,
* it takes the next data word as the start of frame 0 of a new pattern.

The abort marker is not a capture marker, so the pattern number does not
advance, and the next pattern carries the number of the aborted one. A
CONFIG can follow the abort at once, because ``net_partial`` is low.

Test compression
~~~~~~~~~~~~~~~~

A host can take its patterns compressed. The ``compressed`` field of its
CONFIG record selects compression, and ``inputs_log2`` sets the number of
decompressor inputs d_k = 2^``inputs_log2`` (1, 2, 4 or 8). Both fields are
part of the voted node configuration. A compressed host expands d_k input
bits per frame into its w_k scan-in channels with a linear decompressor, and
compacts its w_k scan-out channels into eight outputs with an X-tolerant
compactor before the compare. Compressed and uncompressed hosts can share
one pattern, and a host can change mode between any two patterns. Both
builds carry compression.

Compressed slot
^^^^^^^^^^^^^^^

The slot of a compressed host holds d_k input bits and, with compare on,
eight expect bits and eight mask bits for the compactor outputs, so s_k is
d_k with compare off and d_k + 16 with compare on. ``channels_minus1`` still
sets w_k, the channels that are driven and compacted, and w_k does not
depend on d_k.

================ ========================== ======================================
Slot bit         Meaning                    Used as
================ ========================== ======================================
i                decompressor input i       injected at stage i x 32 / d_k
d_k + o          expect of output o         value expected on compactor output o
d_k + 8 + o      mask of output o           1 compares output o, 0 ignores it
================ ========================== ======================================

Here i runs from 0 to d_k - 1 and o from 0 to 7.

Warm-up and shift frames
^^^^^^^^^^^^^^^^^^^^^^^^

A compressed host needs I_k = 32 / d_k warm-up frames (32, 16, 8 or 4) before
its first shift. It uses the last I_k + L_k frames of every pattern and
ignores the frames before them. The first I_k frames it uses are warm-up
frames, which load the decompressor and pulse neither ``scan_shift`` nor
``scan_ce``, compare nothing and keep ``scan_in`` as it was. Frame
``P - L_k + j`` is shift j, for j = 0 to L_k - 1, exactly as for an
uncompressed host, so shift indices count shift frames only and frames
``P - L_k - I_k`` to ``P - L_k - 1`` are the warm-up frames. A pattern that
holds a compressed host must therefore have P of at least I_k + L_k. Because
P is at most 65,536, a compressed host gets its whole warm-up only with L_k of
at most 65,536 - I_k. A longer chain is still loaded (Errors and other
modes), but not from every state.

Decompressor
^^^^^^^^^^^^

The decompressor is the host's PRPG register of Logic BIST (PRPG and phase
shifter), with the same polynomial and phase shifter. The host has one such
register, because a logic BIST run and a streamed pattern never overlap.

Number the frames that the host uses in a pattern u = 0, 1, 2 and so on,
so that frame u = I_k + j is shift j. Let ``R_u`` be the register after used
frame u. The register is cleared at the first frame the host uses
(``R_-1 = 0``), and at every used frame it steps once and takes the frame's input
bits:

``R_u = step(R_(u-1)) XOR V_u``

Here step is the PRPG step of Logic BIST and ``V_u`` is zero except at the
injection stages, where bit i x 32 / d_k of ``V_u`` is input bit i of frame u.

===== ================================ ======================================
d_k   Injection stages (input 0 first) Warm-up frames I_k
===== ================================ ======================================
1     0                                32
2     0, 16                            16
4     0, 8, 16, 24                     8
8     0, 4, 8, 12, 16, 20, 24, 28      4
===== ================================ ======================================

The stages of a smaller d_k are among those of a larger one. No bit reaches
stage 31 and steps out during the warm-up, so after it bit
``i x 32 / d_k + m`` of ``R_(I_k - 1)`` is input i of warm-up frame
``I_k - 1 - m`` (m = 0 to I_k - 1). The warm-up can therefore set the register
to any of its 2^32 values.

In shift j (used frame u = I_k + j) channel c takes

``scan_in[k][c] = parity(R_u & TAPS[c])``

for c below w_k, with ``TAPS`` of PRPG and phase shifter, and zero at and
above w_k. ``scan_ce`` has bits 0 to w_k - 1 high in the shift cycle, as
uncompressed. The phase shifter's 32 by 32 matrix of ``TAPS`` is
nonsingular, so with the state after the warm-up free, any values of the 32
channels at shift 0 can be reached, and a test can solve for the inputs that
place given care bits on given chains and shifts by linear algebra over
GF(2).

Compactor and compare
^^^^^^^^^^^^^^^^^^^^^

The compactor maps the sampled scan-out of a shift onto eight outputs. Let y
be ``scan_out[k]`` sampled at the rising edge that ends the shift cycle, with
channels at and above w_k taken as zero. Output o is the parity of the
channels c of y whose row in the table below has bit o set. Every channel
feeds a distinct set of exactly three outputs, and each output takes twelve
channels. Channels at and above w_k feed nothing.

======= ====== ======= ====== ======= ====== ======= ======
Channel Row    Channel Row    Channel Row    Channel Row
======= ====== ======= ====== ======= ====== ======= ======
0       0x0B   8       0x23   16      0x15   24      0x49
1       0x16   9       0x46   17      0x2A   25      0x92
2       0x2C   10      0x8C   18      0x54   26      0x25
3       0x58   11      0x19   19      0xA8   27      0x4A
4       0xB0   12      0x32   20      0x51   28      0x94
5       0x61   13      0x64   21      0xA2   29      0x29
6       0xC2   14      0xC8   22      0x45   30      0x52
7       0x85   15      0x91   23      0x8A   31      0xA4
======= ====== ======= ====== ======= ====== ======= ======

With compare on, the outputs of shift j are compared with the expect bits of
the frame of shift j, the same alignment as an uncompressed compare. Output o
mismatches when its mask bit is 1 and it differs from its expect bit. The
masked output XOR vector has bit o set for every mismatching output, and a
shift with a nonzero vector is a failing shift. It sets the sticky fail and is
logged and counted as an uncompressed failing shift is.

Two distinct sets of three outputs share at most two outputs. A channel that
carries unknown values in a shift is left out by clearing the mask bits of
its three outputs, and an error on any other single channel of that shift
still shows on at least one compared output.

Log entries of a compressed host
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

An entry of a compressed host has the ``compacted`` bit set in its entry word
a (FAIL_LOG). Its channel field holds the first failing output (the lowest
set bit of the output XOR vector), and its entry word b holds the output XOR
vector in bits 7:0 and the shift's eight mask bits in bits 15:8, with bits
31:16 zero. An entry whose mask bits are all ones and whose XOR vector equals
one row of the table names that row's channel as the failing channel. Any
other entry, with an output masked or several channels failing at once,
shows only that the shift failed. You find the channels by running the
pattern again with the host uncompressed. Three failing channels can give
the row of a fourth, so an entry that matches a row is a diagnosis, not a
proof.

Latency
^^^^^^^

A compressed host has the latencies of an uncompressed one. The word that
completes a shift frame gives the shift cycle t + k + 3 of Scan ports, and a
word that completes a warm-up frame gives no shift. A compressed failing
shift is logged in the same cycle after its shift as an uncompressed one, so
the merger's log read, ``net_drained`` and K of Pattern flow hold for every
mix of hosts.

Errors and other modes
^^^^^^^^^^^^^^^^^^^^^^

I_k + L_k greater than P is a configuration error of a compressed host. The
host then uses every frame of the pattern and behaves as if the pattern had
``I_k + L_k - P`` more frames at its start whose inputs are all zero. Frame f
is used frame ``u = f + I_k + L_k - P``, frames with u below I_k are warm-up
frames, and the others are shifts j = u - I_k. With P of at most L_k there is
no warm-up frame, and the shifts carry indices L_k - P to L_k - 1 as for an
uncompressed host. The register starts from zero, so chains of such a host
can still be loaded, but the state after a shortened warm-up cannot take
every value.

A compressed slot past the frame (o_k + s_k greater than F) never completes,
so the host never steps its decompressor, shifts or compares, and still
captures.

A logic BIST run ignores ``compressed`` and ``inputs_log2`` and runs the
host's w_k channels directly, as Logic BIST describes. The run loads its seed
into the shared register, and the next streamed pattern clears it at its
first used frame, so a run and a compressed pattern can follow each other
in either order.

Mixed patterns
^^^^^^^^^^^^^^

Every host in a pattern sees the same P, so a compressed host lengthens the
pattern of every host in it by its I_k warm-up frames. In those frames the
slots of uncompressed hosts are padding. With 63 uncompressed hosts of
500-bit chains and one compressed host at d_k = 1, P grows from 500 to 532,
and at most 94% of the stream reaches chains. Group compressed hosts in
patterns of their own, or give them d_k = 8 (four warm-up frames) where they
share a pattern with uncompressed hosts. The stream efficiency of
Throughput is given for uncompressed patterns.

Logic BIST
~~~~~~~~~~

Every scan host also holds a logic BIST pattern source, so a core can be
tested without streaming its patterns. An LBIST packet (LBIST under Ingress
payloads) names the hosts of a run and gives each a PRPG seed, a MISR channel
mask and an expected signature. Each named host then loads and unloads its
core N times from its own PRPG and compacts what comes out in its own MISR.
The run uses the host's configuration from the latest CONFIG: w_k channels,
longest chain L_k, capture window C_k and ``capture_ce_mask``.

Arming and start
^^^^^^^^^^^^^^^^

The root sends the records of an LBIST packet down the chain in the order of
the packet, behind any payload words it has already taken, and then a start
marker that carries N. A host that took a record is armed. It starts its run
when the start marker passes it, so all armed hosts start together, each
delayed by its place in the chain. When the start marker leaves the root in
cycle t, the first shift cycle of host k is cycle t + k + 3. A host that took
no record ignores the run and keeps its kept result.

The record is a run command, not configuration, so a host holds it in plain
registers and not in a voted register (Voted registers). An upset in it
changes the signature or the compare and fails the run. It can make a failing
core pass only by MISR aliasing.

Run sequence
^^^^^^^^^^^^

A run of N patterns is N + 1 shift phases with a capture phase between each
two. Counted from the host's first shift cycle s, shift phase p (p = 0 to N)
covers the L_k cycles from ``s + p (L_k + C_k + 4)``. Each of the first N
shift phases is followed by two idle cycles, the capture window of C_k cycles
and two more idle cycles. The run therefore takes
``(N + 1) L_k + N (C_k + 4)`` cycles from its first to its last shift cycle.
The ports are driven as in streaming, from registers:

=================== ==========================================================
Cycle               Ports of host k
=================== ==========================================================
Shift cycle         ``scan_shift`` high, ``scan_ce`` bits 0 to w_k - 1 high,
                    ``scan_in`` loaded with the phase shifter bits of
                    channels 0 to w_k - 1, zero above w_k
Idle cycle          ``scan_shift``, ``scan_capture`` and ``scan_ce`` low,
                    ``scan_in`` holds
Capture window      ``scan_capture`` high, ``scan_ce`` equal to
                    ``capture_ce_mask``, ``scan_in`` holds
=================== ==========================================================

``scan_in`` keeps its value between shifts, also across the end of a run,
until the next shift of a run or of a pattern.

PRPG and phase shifter
^^^^^^^^^^^^^^^^^^^^^^

The PRPG is a 32-bit Galois LFSR with the primitive polynomial
x^32 + x^22 + x^2 + x + 1. It is loaded with the seed when the run starts.
Let S_i be its state in the i-th shift cycle of the run, counted from 0 over
all shift phases, so S_0 is the seed. Channel c takes
``scan_in[c] = parity(S_i & TAPS[c])`` in that cycle, and the PRPG then steps
once:

``S_(i+1) = (S_i << 1) XOR (S_i[31] ? 0x0040_0007 : 0)``, kept to 32 bits.

The phase shifter taps of channel c are the PRPG bits c, (5c + 3) mod 32 and
(13c + 17) mod 32, given here as the mask ``TAPS[c]``:

======= ======== ======= ======== ======= ======== ======= ========
Channel Taps     Channel Taps     Channel Taps     Channel Taps
======= ======== ======= ======== ======= ======== ======= ========
0       00020009 1       40000102 2       00002804 3       01040008
4       00800030 5       10040020 6       80000042 7       000010C0
8       02000900 9       00010240 10      00280400 11      04000801
12      80003000 13      04002010 14      00004280 15      0010C000
16      00090002 17      01024000 18      28040000 19      00080104
20      00300080 21      00201004 22      00428000 23      10C00000
24      09000200 25      02400001 26      04000028 27      08010400
28      30008000 29      20100400 30      42800000 31      C0000010
======= ======== ======= ======== ======= ======== ======= ========

MISR
^^^^

The MISR is a 32-bit Galois register with the primitive polynomial
x^32 + x^7 + x^5 + x^3 + x^2 + x + 1. It is zero when the run starts. It takes
the scan-out of every shift cycle of shift phases 1 to N, in shift order, and
never that of shift phase 0, whose values come from the chain contents
before the run. The scan-out of a shift cycle is ``scan_out[k]`` sampled at
the rising edge that ends the cycle, as in streaming. With v the sampled
vector ANDed with ``misr_mask`` and with the channel mask of w_k (channel c
at bit c), the MISR M steps to

``(M << 1) XOR (M[31] ? 0x0000_00AF : 0) XOR v``, kept to 32 bits.

A channel known to carry unknown values is left out by clearing its bit in
``misr_mask``. The signature is M after the last sample of shift phase N.

End of a run and kept result
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

At the end of a complete run the host compares the signature with the
expected signature of its record. A mismatch sets the host's sticky fail, as
a failing shift does, and a match leaves it as it was. The host keeps its
result until its next run starts, or until an abort ends that run before its
start (Abort):

================== ===========================================================
Field              Value
================== ===========================================================
pass               The run completed and the signature matched
aborted            The run was ended by a pattern abort
signature          The MISR at the end of the run or at the abort
patterns           Capture windows completed, N for a complete run
================== ===========================================================

After ``rst_n`` no host has a kept result, and the kept host map is empty.
A reset in the middle of a run ends it with the rest of the ``clk`` logic.
The scan ports of every host go low, no LBIST_RESULT is sent, and every node
is inactive, so an LBIST is refused until a CONFIG activates its hosts again.
``trst_n`` alone does not disturb a run.

A running host ignores data words and capture markers, and it neither
compares nor logs. Streaming and a run never drive a host's ports in the
same cycle.

Abort
^^^^^

A change of ``NET_OWNER`` while a run is in progress ends it, as it ends a
partly sent pattern (Pattern abort). The root sends the abort marker behind
the records, in place of the start marker if that has not yet left, or after
it. The start marker and the abort marker both leave only once the merger
has read the kept results for every earlier LBIST_RESULT, of a run or of a
result read, so a run never changes a result that an earlier LBIST_RESULT
reports.
When the abort marker leaves the root in cycle t, host k makes no shift
and no capture cycle from cycle t + k + 3 on, and a capture window open at
that point is cut short. An armed host that had not started and a running
host both end with aborted set and pass clear. The compare is skipped and
the sticky fail is left as it was. The signature of an aborted run is the
MISR at the abort and is not meant to be compared. An armed host that had not
started reports signature zero and patterns zero. A host whose last shift
cycle comes before cycle t + k + 3 completes its run and keeps its complete
result. The LBIST_RESULT of the run is still sent.

Run in progress
^^^^^^^^^^^^^^^

A run is in progress (``STATUS.LBIST_RUN``) from the edge at which the root
takes the last word of an LBIST packet that is not refused, until the
LBIST_RESULT of the run has been started in the merger. The root holds it
until the start (or abort) marker has passed the last node and the OR tree of
the hosts' busy flags, which has a latency of three cycles, shows every host
idle. The rules of After the verdict for a run in progress apply for all of
that time, so no STREAM word can reach a host that is still running.

LBIST_RESULT
~~~~~~~~~~~~

At the end of every run the merger sends one LBIST_RESULT with an entry for
every host of the run's map, in ascending host order, to the destination in
register ``CTRL`` as it stands when the merger starts the packet. The packet
leaves after every FAIL_LOG of the patterns sent before the LBIST packet.
A CONTROL with bit 2 set sends the kept results of the last run's hosts again,
to the source of the CONTROL. The last run is that of the latest LBIST that
was not refused. Before the first such LBIST after ``rst_n``, the result read
sends an LBIST_RESULT with no entry.

======================= ======= ===========================================
Word                    Bits    Field
======================= ======= ===========================================
0                       6:0     Entries, 0 to 64
0                       16      Sent again by a CONTROL result read
Entry word a            5:0     Host index
Entry word a            8       pass
Entry word a            9       aborted
Entry word a            31:16   patterns
Entry word b            31:0    signature
======================= ======= ===========================================

Bits not listed are zero. The packet has 1 + 2 H payload words for H hosts,
at most 129, so it is never cut for the mailbox. A full mailbox drops it like
any other response, and a CONTROL result read fetches it again.

Let e be the cycle in which the last armed host to end its run ends it. That
is its last shift cycle, or, for a host that an abort ends, the cycle from
which Abort stops its shifts and captures. Let f be the cycle in which the
start marker, or the abort marker sent in its place, passes the last node
(``f = t + num_nodes``, with t the cycle in which that marker leaves the
root). When the egress port is ready and sends no other response, the first
header word of the LBIST_RESULT is offered on the egress port no later than
48 cycles after the later of e and f.

Core wrappers
~~~~~~~~~~~~~

A core can sit inside a core wrapper, ``cpn_wrapper`` (Core wrapper), whose
wrapper serial port (WSP) the host drives and whose wrapper parallel port
(WPP) is the host's scan port. Every host has a WSP, in both builds. The
instruction of a host's wrapper is the ``instruction`` field of its CONFIG
record (CONFIG under Ingress payloads), part of the voted node
configuration. A host left at WS_BYPASS (the value after ``rst_n``) never
drives its WSP, so a host whose core has no wrapper works as before.

The instructions fall into three classes, which set what the host does:

=================== ============================================= =========================================================
Class               Instructions                                  Host behaviour
=================== ============================================= =========================================================
Functional          WS_BYPASS, WS_CLAMP, WS_SAFE                  As an unwrapped host
Parallel test       WP_EXTEST, WP_INTEST                          Shifts on the WPP; update and capture window
Serial test         WS_PRELOAD, WS_EXTEST, WS_INTEST              Shifts channel 0 through the WSP; update and capture window
=================== ============================================= =========================================================

The parallel and serial classes together are the test instructions.

Wrapper serial port
^^^^^^^^^^^^^^^^^^^

=================== ====== ==========================================================
Port                Dir    Meaning
=================== ====== ==========================================================
``wsi[k]``          out    Serial data to the wrapper
``wso[k]``          in     Serial data from the wrapper, sampled like ``scan_out``
``wrstn[k]``        out    Wrapper reset, active low
``select_wir[k]``   out    Selects the WIR between WSI and WSO
``shift_wr[k]``     out    Shift the selected register
``capture_wr[k]``   out    Capture into the selected register
``update_wr[k]``    out    Update the selected register
=================== ====== ==========================================================

WRCK is ``clk``. The wrapper acts at the rising edge of ``clk`` that ends a
cycle in which a control signal is high, for update as for shift and
capture, so unlike the timing of IEEE 1500 nothing happens on a falling
edge. Every WSP output except ``wrstn`` is a host register. ``wrstn[k]`` is
the host's own synchronized reset net, with no flop of its own, so it is low
exactly while the ``clk`` logic is in reset, and a reset of the fabric returns
every wrapper to WS_BYPASS. At most one of ``shift_wr``, ``capture_wr`` and
``update_wr`` is high in a cycle, and ``scan_shift`` is never high together
with ``capture_wr`` or ``update_wr``. ``wsi`` holds its value between shifts and
is zero after reset. A core without a wrapper needs ``wso[k]`` tied low.

WIR load
^^^^^^^^

When a new configuration takes effect at node k (Configuration) and its
instruction differs from the one host k loaded last, the host loads the WIR
in WIR_LOAD_CYCLES = 6 consecutive cycles at its WSP, with ``select_wir``
high in all six:

===== ======================================================================
Cycle WSP
===== ======================================================================
0     ``capture_wr``: the wrapper copies its instruction into the WIR shift stage
1-4   ``shift_wr``, ``wsi`` = bit 0, 1, 2, 3 of the new opcode
5     ``update_wr``: the new opcode takes effect
===== ======================================================================

The host samples ``wso`` at the edges that end cycles 1 to 4, which gives
bits 0 to 3 of the opcode the wrapper held, and compares them with the
opcode it loaded last (WS_BYPASS after ``rst_n``). A mismatch sets the host's
sticky wrapper-error flag. The flag stays set until a sticky-fail clear
(CONTROL bit 1), and a mismatch found in the cycle the clear reaches the host
keeps it set. ``STATUS.WRAPPER_ERROR`` is the OR of every host's flag, and
``WRAP_ERR_LO`` and ``WRAP_ERR_HI`` give the flag of each host. The new
opcode counts as loaded whatever the readback gave.

When the end-of-configuration marker leaves the root in cycle t, host k's
load occupies cycles t + k + 3 to t + k + 8, and a readback mismatch shows
in the host's flag from cycle t + k + 9 at the latest. After the end marker of a
CONFIG that changes the instruction of any node, the root sends nothing
(data, records, end markers, capture, abort or logic BIST markers) for
WIR_GAP = 8 cycles, so the next word leaves no earlier than cycle t + 9 and
reaches host k after its load has ended. A CONFIG that changes no
instruction adds no gap. An instruction changes at a node whether or not
the node is active, so a core can be put into WS_SAFE while its host takes no
part in patterns. A node that ``clear_others`` makes inactive keeps its
instruction.

Serial instructions
^^^^^^^^^^^^^^^^^^^

Under a serial instruction the host carries its channel 0 through the WSP.
The rules of Frames and slots, Patterns and Compare and failure log hold with
w_k = 1, and L_k is the length of the wrapper's WBR. In every shift cycle the
host drives ``shift_wr`` high and ``wsi`` with the scan-in bit, in place of
``scan_shift`` and ``scan_in[k][0]``, and it samples ``wso`` at the edge that
ends the cycle as the scan-out of channel 0. The compare, the failure log and
the sticky fail are as for a parallel host. ``scan_in[k]`` is loaded with
zero in each shift cycle and holds it between shifts, ``scan_shift[k]`` stays
low, and ``scan_ce[k]`` is zero in the shift cycles.

Capture window under a test instruction
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Under a test instruction the capture window of host k is delayed by
N - 1 - k cycles, where N is ``num_nodes``, so that every host under a test
instruction updates and captures in the same cycles. When the capture marker
leaves the root in cycle t, the window covers cycles t + N + 2 to
t + N + 1 + C_k at every such host:

===================== ===========================================================
Cycle                 Host k's ports
===================== ===========================================================
t + N + 2             ``update_wr`` high alone; ``scan_capture`` low, ``scan_ce`` zero
t + N + 3             ``capture_wr`` high, ``scan_capture`` high, ``scan_ce`` equal to
                      ``capture_ce_mask``
t + N + 4 to          ``scan_capture`` high, ``scan_ce`` equal to ``capture_ce_mask``
t + N + 1 + C_k
===================== ===========================================================

A pattern shifts in its stimulus, applies it at the update, and captures
the boundary's and the core's response to it at one edge, so the core sees
C_k - 1 capture cycles and C_k must be at least 2. ``select_wir`` is low in
the window. A host under a functional instruction keeps the window of
Patterns (cycles t + k + 3 to t + k + 2 + C_k) and never pulses ``update_wr``
or ``capture_wr`` in it.

The capture gap of a pattern that some host active under a test
instruction runs is G = max C_k + K + N - 1, with the maximum over the
hosts active under the configuration the pattern ran with, so every window
has closed before any host sees the next word. Other patterns keep
G = max C_k + K.

Logic BIST under a wrapper
^^^^^^^^^^^^^^^^^^^^^^^^^^

A run (Logic BIST) uses the WPP only, and the host pulses no WSP signal
during a run. Under WS_CLAMP the core's inputs hold the values of the WBR
update stage and under WS_SAFE the safe values, and its outputs are held
likewise, so the run neither disturbs the neighbours nor sees their traffic.
The model predicts the signature from the core model with those input values.
Under WP_INTEST the WBR chains are shifted on their channels like internal
chains, but no update or capture reaches them, so each WBR chain acts as a
shift register of its length between the PRPG and the MISR, and the core's
inputs hold the update stage. Under WP_EXTEST the core sees no shift,
capture or clock enable, so the internal chains hold, and the WBR chains
shift as under WP_INTEST. An LBIST that names a
host under a serial instruction is refused.

Refusals and resets
^^^^^^^^^^^^^^^^^^^

The root checks every record of a CONFIG, including one whose node is at or
above ``num_nodes``. The CONFIG is refused (ERROR REFUSED) and changes no
node's configuration when any record has:

* an ``instruction`` that is not listed (opcodes 8 to 15),
* a test instruction with ``capture_minus1`` of 0 (C_k = 1),
* a serial instruction with ``channels_minus1`` other than 0 or with
  ``compressed`` set.

The records of a refused CONFIG have already gone down the chain, so the
root ends it with an end marker that has its cancel flag set, and every node
drops the records it holds and keeps its configuration. A refused CONFIG
sends no WIR load and adds no gap.

A reset of ``clk`` in the middle of a pattern ends it with the rest of the
``clk`` logic (Logic BIST, End of a run and kept result, for runs). Every node
becomes inactive with instruction WS_BYPASS, ``wrstn`` returns every wrapper
to WS_BYPASS, so every core is back on its functional connections, and the
network takes a CONFIG and a pattern as soon as ``rst_n`` has risen. A core
left holding test data must be reset by the system before functional use
(Core wrapper, Integration).

Core wrapper
------------

``cpn_wrapper`` is an IEEE 1500 wrapper that you place around a core that
needs one. It is a separate module of the IP in ``rtl/wrapper/`` with its own
file list, ``rtl/wrapper.f``, and the tops do not contain it. It holds a
wrapper instruction register (WIR), a one-bit bypass register (WBY), a
wrapper boundary register (WBR) with one cell on every functional input and
output of the core, the wrapper serial port (WSP) from the host, and the
wrapper parallel port (WPP), which is the host's scan port. Everything runs
on ``clk``.

Parameters
~~~~~~~~~~

======================= ================================ =============================================
Parameter               Type                             Meaning
======================= ================================ =============================================
``CFG.inputs``          ``cpn_wrapper_cfg_t``            I, functional inputs of the core, 1 or more
``CFG.outputs``                                          O, functional outputs of the core, 0 or more
``CFG.chains``                                           Internal scan chains of the core, 0 to 31
``CFG.wbr_chains``                                       M, WBR chains on the WPP, 1 to I + O, and
                                                         ``chains`` + M at most 32
``SAFE_INPUTS``         ``logic [I-1:0]``                Value held on the core's inputs under WS_SAFE
                                                         and the EXTEST instructions
``SAFE_OUTPUTS``        ``logic [max(O, 1)-1:0]``        Value held on the functional outputs under
                                                         WS_SAFE and the INTEST instructions
======================= ================================ =============================================

The WPP has W = ``chains`` + M channels. Channels 0 to ``chains`` - 1 carry
the internal chains and channels ``chains`` to W - 1 the WBR chains, so the
host's w_k counts both.

Ports
~~~~~

With I, O and W as above, Oc = max(O, 1) and Cc = max(``chains``, 1):

======================= ====== ========= ==================================================
Port                    Dir    Width     Meaning
======================= ====== ========= ==================================================
``clk``                 in     1         WRCK, the fabric clock
``wrstn``               in     1         WSP reset, active low, asynchronous
``wsi``                 in     1         WSP serial in
``wso``                 out    1         WSP serial out
``select_wir``          in     1         WSP, selects the WIR
``shift_wr``            in     1         WSP shift
``capture_wr``          in     1         WSP capture
``update_wr``           in     1         WSP update
``wp_si``               in     W         WPP scan-in, from the host's ``scan_in``
``wp_so``               out    W         WPP scan-out, to the host's ``scan_out``
``wp_shift``            in     1         WPP shift, from ``scan_shift``
``wp_capture``          in     1         WPP capture, from ``scan_capture``
``wp_ce``               in     W         WPP clock enables, from ``scan_ce``
``core_si``             out    Cc        Scan-in of the internal chains
``core_so``             in     Cc        Scan-out of the internal chains
``core_shift``          out    1         Shift strobe of the core
``core_capture``        out    1         Capture strobe of the core
``core_ce``             out    Cc        Clock enables of the internal chains
``func_in``             in     I         Functional inputs from the interconnect
``core_in``             out    I         Functional inputs of the core
``core_out``            in     Oc        Functional outputs of the core
``func_out``            out    Oc        Functional outputs to the interconnect
======================= ====== ========= ==================================================

With no output (O = 0), ``func_out`` is one bit driven low and ``core_out``
is ignored. With no internal chain, ``core_si``, ``core_shift``,
``core_capture`` and ``core_ce`` are driven low and ``core_so`` is ignored.

Instructions
~~~~~~~~~~~~

The WIR is WIR_W = 4 bits long. An opcode that is not listed decodes as
WS_BYPASS, although the WIR keeps and shifts out the opcode it was given.

======== ============== ==========================================================
Opcode   Instruction    Purpose
======== ============== ==========================================================
0x0      WS_BYPASS      Functional mode, WBY between WSI and WSO
0x1      WS_PRELOAD     Load the WBR serially while the core runs functionally
0x2      WS_EXTEST      Test the interconnect, WBR serial
0x3      WS_INTEST      Test the core through its boundary, WBR serial
0x4      WS_CLAMP       Hold inputs and outputs from the WBR update stage
0x5      WS_SAFE        Hold inputs and outputs at the safe values
0x6      WP_EXTEST      Test the interconnect, WBR chains on the WPP
0x7      WP_INTEST      Test the core through its boundary, WBR chains on the WPP
======== ============== ==========================================================

WIR, WBY and WSO
~~~~~~~~~~~~~~~~

The WIR has a shift stage and an update stage. The update stage is a voted
register of three copies that corrects an upset in one copy at the next
edge, so a single upset never changes the instruction. ``wrstn`` low sets
the update stage to WS_BYPASS, the shift stage to zero and WBY to zero. With
``select_wir`` high, at the end of a cycle:

* ``capture_wr`` copies the update stage into the shift stage,
* ``shift_wr`` shifts the shift stage one place towards bit 0 and enters
  ``wsi`` at bit 3,
* ``update_wr`` copies the shift stage into the update stage.

With ``select_wir`` low, the same three signals act on the register that the
instruction places between WSI and WSO: the WBR under a serial instruction,
WBY otherwise. WBY takes ``wsi`` on ``shift_wr`` and zero on ``capture_wr``.
``wso`` shows, combinationally from flops, bit 0 of the WIR shift stage when
``select_wir`` is high, otherwise cell 0 of the WBR under a serial
instruction and WBY under the others.

WBR
~~~

The WBR has L = I + O cells. Cell i, for i below I, sits on functional input
i, and cell I + o on functional output o. Each cell has a shift stage S and an
update stage U. ``wrstn`` low loads every U with its safe value. S is not
reset.

As one serial register (serial instructions), ``wsi`` enters cell L - 1, each
shift moves cell i + 1 into cell i, and cell 0 drives ``wso``. After L shifts,
the bit of shift j is in cell j, and shift j takes out the bit that cell j
held before the shifts.

On the WPP (parallel instructions) the cells are split into M chains of
consecutive cells. With q = L div M and r = L mod M, chain c has q + 1 cells
for c below r and q cells otherwise, and chain 0 starts at cell 0. Chain c
shifts in a cycle with ``wp_shift`` and ``wp_ce[chains + c]`` high: its
highest cell takes ``wp_si[chains + c]``, each cell moves towards the lowest,
and its lowest cell drives ``wp_so[chains + c]``. A host under a parallel
instruction therefore needs L_k at least q + 1 (or q when r is 0) as well as
the longest internal chain.

Each cell acts at the end of a cycle:

=============== ===================================== ========================================
Event           Instructions                          Effect
=============== ===================================== ========================================
Shift           Serial: ``shift_wr`` and not          S takes the next cell's S, or the
                ``select_wir``. Parallel: as above    chain's scan-in
Capture         Test instructions, ``capture_wr``     S takes the capture source below
                and not ``select_wir``
Update          Test instructions, ``update_wr``      U takes S
                and not ``select_wir``
=============== ===================================== ========================================

Under WS_BYPASS, WS_CLAMP and WS_SAFE the WBR neither shifts, captures nor
updates.

Paths
~~~~~

The paths of every cell and of the core's scan strobes under every
instruction:

============ ============== =============== ================= ================= ======================== ========================
Instruction  Input cell i:  ``core_in[i]``  Output cell o:    ``func_out[o]``   ``core_shift``           ``core_capture``,
             captures                       captures                                                     ``core_ce``
============ ============== =============== ================= ================= ======================== ========================
WS_BYPASS    nothing        ``func_in[i]``  nothing           ``core_out[o]``   ``wp_shift``             ``wp_capture``, ``wp_ce``
WS_PRELOAD   ``func_in[i]`` ``func_in[i]``  ``core_out[o]``   ``core_out[o]``   low                      low
WS_EXTEST    ``func_in[i]`` safe value      ``core_out[o]``   U                 low                      low
WS_INTEST    U              U               ``core_out[o]``   safe value        low                      ``wp_capture``, ``wp_ce``
WS_CLAMP     nothing        U               nothing           U                 ``wp_shift``             ``wp_capture``, ``wp_ce``
WS_SAFE      nothing        safe value      nothing           safe value        ``wp_shift``             ``wp_capture``, ``wp_ce``
WP_EXTEST    ``func_in[i]`` safe value      ``core_out[o]``   U                 low                      low
WP_INTEST    U              U               ``core_out[o]``   safe value        ``wp_shift``             ``wp_capture``, ``wp_ce``
============ ============== =============== ================= ================= ======================== ========================

Here U is the cell's update stage and the safe value is bit i of
``SAFE_INPUTS`` or bit o of ``SAFE_OUTPUTS``. ``core_ce`` is ``wp_ce``
bits 0 to ``chains`` - 1 where the table gives ``wp_ce``. ``core_si``
always equals ``wp_si`` bits 0 to ``chains`` - 1, and ``wp_so`` bits 0 to
``chains`` - 1 always equal ``core_so``. ``wp_so`` bits ``chains`` to
W - 1 are the WBR chains' outputs under WP_EXTEST and WP_INTEST and zero
otherwise. The functional paths are combinational, and the value on
``func_out`` and ``core_in`` under a held instruction changes only at an
update.

Integration
~~~~~~~~~~~

Connect the wrapper of core k to host k's ports: the WSP to ``wsi[k]``,
``wso[k]``, ``wrstn[k]``, ``select_wir[k]``, ``shift_wr[k]``,
``capture_wr[k]`` and ``update_wr[k]``, ``wp_si`` to ``scan_in[k]``,
``wp_shift`` to ``scan_shift[k]``, ``wp_capture`` to ``scan_capture[k]``,
``wp_ce`` to ``scan_ce[k]`` and ``wp_so`` to ``scan_out[k]``, each on
channels 0 to W - 1, with the remaining ``scan_out[k]`` bits tied low. The
wrapper's ``clk`` is the fabric clock.

Configure a wrapped host as follows:

============ ======================================================================
Instruction  CONFIG record of host k
============ ======================================================================
Functional   w_k and L_k of the internal chains, as for a bare core
Parallel     w_k = W, L_k the longest of the internal chains and the WBR chains
Serial       w_k = 1, L_k = L, ``compressed`` clear
============ ======================================================================

Every test instruction needs C_k of at least 2. A core under WS_INTEST
steps C_k - 1 times per pattern. Compression works under the functional and
parallel instructions, with the WBR chains among the compressed channels.

A reset of the fabric resets every wrapper through ``wrstn``, which puts
every core back on its functional connections with whatever its flops held.
A core that was under a test instruction may then hold test data, so the
system must reset it before it is used. The WIR readback of the next load
reports a wrapper left in another instruction, for example after an upset
of ``wrstn`` outside the block.

Memory wrapper and repair
-------------------------

Every macro m has a wrapper between its functional port (``func_req[m]``,
``func_rdata[m]``) and its raw macro (``raw_req[m]``, ``raw_rdata[m]``). The
wrapper holds the macro's repair word in a voted register, remaps spare rows,
substitutes spare columns, multiplexes MBIST onto the raw port and captures
correctable-error events. All wrappers are reached through one repair bus,
which carries the writes of the OTP loader, REPAIR packets, the analyzer, the
scrubber and soft repair.

Geometry and addressing
~~~~~~~~~~~~~~~~~~~~~~~

Macro m has the geometry ``geom[macro_type[m]]`` of the configuration. In this
section W is its width, D its depth, X its column mux, S_c its spare columns
and S_r its spare rows. D and X are powers of two.

=================== ===================================================
Quantity            Value
=================== ===================================================
Raw width           W + S_c IOs. Spare column s is raw IO ``W + s``
Raw depth           D + S_r x X words
Logical rows        D / X, numbered 0 to D / X - 1
Spare row i         raw row D / X + i, at the top of the array
Raw address         ``row x X + colsel``
=================== ===================================================

A logical address a (taken modulo D) lies in row ``a / X`` and column select
``a mod X``. Both are bit fields of a, since X is a power of two. Each IO owns
X physical columns, and IO k at column select c sits in physical column

    ``cpn_phys_col(k, c, X, mirror) = k x X + s``,

where s is ``X - 1 - c`` for an odd k when the geometry's mirror flag is set,
and c otherwise. Spare IOs use the same function with their raw index
``W + s``. The wrappers, the analyzer and the model all use this function and
``cpn_bg_bit`` from ``cpn_pkg``.

Repair word
~~~~~~~~~~~

The repair word (``cpn_repair_word_t``) is 64 bits. Field ``col[j]`` belongs
to spare column j (raw IO ``W + j``) and field ``row[i]`` to spare row i.

======= ============ ===================================================
Bits    Field        Meaning
======= ============ ===================================================
7:0     col[0].io    IO replaced by spare column 0
8       col[0].en    Spare column 0 in use
17:9    col[1]       Spare column 1, same layout
26:18   col[2]       Spare column 2
35:27   col[3]       Spare column 3
47:36   row[0].row   Logical row replaced by spare row 0
48      row[0].en    Spare row 0 in use
61:49   row[1]       Spare row 1, same layout
63:62   reserved     Zero
======= ============ ===================================================

Fields beyond the macro's own spares (``col[j]`` with j >= S_c, ``row[i]``
with i >= S_r) should be zero. A spare found bad is recorded as a disabled
field whose index is all ones (``io`` = 0xFF, ``row`` = 0xFFF). The wrapper
stores and returns every bit as written, but steering uses only the fields of
its own spares, and only a ``col[j]`` whose ``io`` is below W.

Next to the word, the wrapper keeps a modified flag and, for every spare
column, a pending bit and an aged bit. All of them are zero after ``rst_n``
and are voted registers. Each has three copies, and every copy reloads from
the majority of the three in every cycle unless the register is written, in
which case all three take the new value. A single upset is therefore
corrected at the next clock edge, and the voted value, which drives
``repair_word[m]`` and the steering, does not change.

Functional access
~~~~~~~~~~~~~~~~~

A functional request (``func_req[m].en`` high) is passed to the raw port in
the same cycle, after row remap and column substitution. Read data appears on
``func_rdata[m]`` in the next cycle, as with a plain synchronous macro, so the
raw macro must return its data in the cycle after its request. Writes have no
mask and write every raw IO. The write data of a read is zero, and when no
request is passed on, ``raw_req[m]`` is all zero. In every cycle,
``func_rdata[m]`` is ``raw_rdata[m]`` after the read substitution, so it is
meaningful only in the cycle after a functional read.

Row remap
    If the request's row equals ``row[i].row`` of an enabled spare row i, the
    access goes to raw row ``D / X + i`` at the same column select. If two
    enabled fields name the row, the lower i is used. Other rows are not
    moved.

Column substitution on write
    Every IO is written to its own column. A spare column j whose field is
    enabled (committed or pending, see Soft repair) is written with the data
    bit of IO ``col[j].io``. A spare column that is not in use is written
    with zero.

Column substitution on read
    Bit k of the read data is taken from spare column j when ``col[j]`` is
    enabled, names IO k and is not pending. If several fields qualify, the
    lowest j is used. Otherwise bit k comes from IO k's own column.

The row remap uses the repair state of the request cycle, and the read
substitution uses the state of the cycle in which the data is returned. The
steering is decoded straight from the voter outputs, so an upset in one copy
never changes it.

Functional requests are passed on during and after ``rst_n`` as well. Until
a clean repair image has been applied, they are not repaired, so you must
hold functional traffic until ``SCRUB_STATUS.APPLIED`` is set (Repair
scrub). With a clean boot image that is the cycle in which ``repair_ready``
rises. After a bad boot image (``STATUS.BOOT`` = 2) it is the end of the
first scrub pass that reads a clean image, because the RESTOREs of that pass
turn spare rows and columns on at once.

Repair bus
~~~~~~~~~~

The repair bus takes requests (``cpn_rb_req_t``) from five sources and
broadcasts them to the wrappers through a registered tree.

====== =================== =====================================
Index  Source              Operations used
====== =================== =====================================
0      ``RB_SRC_LOADER``   LOAD, READ, RESTORE, COMMIT
1      ``RB_SRC_PACKET``   WRITE (REPAIR packets)
2      ``RB_SRC_BIRA``     WRITE (analyzer results with apply)
3      ``RB_SRC_SOFT``     ADD_COLUMN
4      ``RB_SRC_REGS``     READ
====== =================== =====================================

The bus grants at most one request per cycle. A source holds its valid and
request until ready, and its ready is high in exactly the cycle in which it is
granted. Sources are served round robin: after source s is granted, the
priority order is s + 1, s + 2, ..., s (modulo five), and after ``rst_n``
source 0 comes first. Nothing is granted while ``rst_n`` is low or in the
first cycle after its release. While ``repair_ready`` is low, only
``RB_SRC_LOADER`` is granted, so an early REPAIR or analyzer write can never
be overwritten by the boot load.

A source is eligible in a cycle in which it holds a request and may be
granted. An eligible source is granted no later than its fifth consecutive
eligible cycle, because at most the four other sources go ahead of it.

Latency is fixed. With M macros, let K be 0 for M up to 8, 1 for M up to 64
and 2 above. For a request granted in cycle g:

* the wrapper executes it in cycle g + 1 + K,
* its effect is visible at ``repair_word[m]`` and in the steering from cycle
  g + 2 + K,
* its response is on the bus in cycle g + 3 + 2K.

Requests therefore take effect in grant order, on one macro and across
macros, and every operation sees the state left by the one granted before
it. Every granted request gets exactly one response (``cpn_rb_rsp_t``), in
grant order, broadcast to all sources with ``src``, ``op`` and ``macro``
copied from the request. A request for a macro index at or above
``num_macros`` reaches no wrapper and is answered with ``RB_NO_MACRO`` at the
same latency, with the word and flags zero.

In every other response, ``word`` and ``modified`` are the values after the
operation, and ``disagree`` is high when the three copies of any of the
wrapper's voted registers differed in the cycle the operation was executed.

Operations
~~~~~~~~~~

============== ================================================== ==============================
Operation      Effect in the wrapper                              Status
============== ================================================== ==============================
LOAD           Writes the word, clears modified, pending, aged    ``RB_OK``
RESTORE        If modified is clear and ``bist_active`` is low,   ``RB_OK``, ``RB_ALREADY``
               writes the word and clears pending and aged.
               Under MBIST answers ``RB_ALREADY`` and changes
               nothing. Otherwise changes nothing
WRITE          Writes the word, sets modified, clears pending     ``RB_OK``
               and aged
ADD_COLUMN     Gives a spare column to IO ``io`` for writes only  ``RB_OK``, ``RB_NO_SPARE``,
               (see Soft repair)                                  ``RB_ALREADY``
COMMIT         Advances the pending spare columns (see Soft       ``RB_OK``
               repair)
READ           Changes nothing                                    ``RB_OK``
============== ================================================== ==============================

LOAD, WRITE and an applied RESTORE take effect at once for reads and writes.
They are meant for macros that are not in functional use (at boot, on the
tester, after MBIST). A read through a spare that one of them has just
enabled returns whatever that spare holds. A RESTORE answered with
``RB_ALREADY`` or with modified set was not applied. A RESTORE is refused
under MBIST so that a run never sees the steering change in its middle.

Soft repair
~~~~~~~~~~~

ADD_COLUMN brings a spare column into use under live traffic in two steps, so
reads never see a spare that has not been filled.

1. ADD_COLUMN for IO k answers ``RB_ALREADY`` and changes nothing if an
   enabled ``col[j]`` (j < S_c) names k, whether pending or not. It answers
   ``RB_NO_SPARE`` and changes nothing if k >= W or if no spare column is
   free. A spare column j < S_c is free when ``col[j].en`` is clear and
   ``col[j].io`` is not all ones, so a bad spare is never taken. Otherwise
   the lowest free j gets ``col[j] = {en: 1, io: k}``, pending[j] is set,
   aged[j] is cleared and modified is set. From then on every write of IO k
   also goes to spare j, while reads of IO k still come from its own column.
2. A COMMIT visits every pending spare column. A column whose aged bit is
   clear gets it set. A column whose aged bit is set has pending and aged
   cleared, and reads of its IO switch to the spare from then on.

Reads therefore switch at the second COMMIT after ADD_COLUMN, never at the
first. The scrubber sends COMMIT once per repair-scrub interval, and the
system's memory scrub must rewrite every word of the macro within one such
interval. Between the two COMMITs a full interval of writes has gone to the
spare, so it holds current data when reads switch.

MBIST access
~~~~~~~~~~~~

While the engine holds ``bist_sel`` high, ``bist_active[m]`` is high, the
wrapper ignores functional requests, and the raw port is driven by the
engine's broadcast operation (``cpn_bist_op_t``). An operation is carried out
when its ``valid`` is high and its address is in range. ``we`` writes and
``re`` reads and compares. With both set, the operation is a write.

============ ================= ========================================= =====================
``bist_raw`` Address           Access                                    In range
============ ================= ========================================= =====================
1 (raw)      Raw address       Raw array, no row remap or substitution,  below D + S_r x X
                               spare rows and columns included
0 (repaired) Logical address   Row remap and column substitution as for  below D
                               a functional access
============ ================= ========================================= =====================

An address out of range is ignored, so in parallel mode a smaller macro skips
the addresses past its own depth.

The data of every cell comes from the background and polarity of the
operation:

    ``cpn_bg_bit(bg, polarity, r[0], col[0])``, with
    ``col = cpn_phys_col(k, c, X, mirror)``,

where, in raw mode, r is the raw row, c the column select and k the raw IO
(spares included). In repaired mode r is the logical row and k the logical IO
(below W), so the repaired memory shows the same pattern as a fault-free one.
``cpn_bg_bit`` gives the value below for the background ``bg``
(``cpn_bg_e``), inverted when ``polarity`` is set.

=== ============= ===================
bg  Background    Value
=== ============= ===================
0   Solid         0
1   Checkerboard  ``r[0] xor col[0]``
2   Row stripe    ``r[0]``
3   Column stripe ``col[0]``
=== ============= ===================

A write stores this data. A read compares the returned data (raw in raw mode,
after substitution in repaired mode) with it.

A read carried out in cycle t reports a mismatch in cycle t + 2 on
``bist_fail`` (``cpn_bist_fail_t``). ``valid`` is high for that one cycle,
``row`` and ``colsel`` give the address compared, and ``io_fail`` has a bit
set for each failing IO. In raw mode ``row`` is the raw row and ``io_fail``
is in raw IO order, spares at bits W and up. In repaired mode ``row`` is the
logical row and only bits below W can be set. A read without a mismatch
reports nothing, and ``bist_fail`` is all zero in every cycle without a
report.

``bist_sticky`` is set in the cycle a fail is reported and stays high until
the cycle after ``bist_clear``. In terms of cycles,
``sticky(t + 1) = (sticky(t) and not bist_clear(t)) or bist_fail.valid(t + 1)``,
so a fail reported right after a clear is kept.

ECC events
~~~~~~~~~~

``ecc_event[m]`` reports a corrected bit of a functional read by its logical
address and bit. The wrapper maps it to the physical column that holds the
bit: ``cpn_phys_col(k, a mod X, X, mirror)`` for bit k, or the same with
``W + j`` when reads of bit k come from spare column j in the event's cycle.
Events for a bit at or above W are ignored. The system must report an event
at most four cycles after the cycle in which the read data is on
``func_rdata[m]``. An operation executed in cycle e that changes a ``col``
field or a pending bit can change the read steering, so an event arriving
in cycles e + 1 to e + 4 may belong to a read made before the change. Such
an event is not held and is counted in ``ecc_lost``.

The wrapper holds one event and offers it to soft repair with a valid and
ready handshake (``ecc_phys_valid``, ``ecc_phys_col``, ``ecc_phys_ready``),
from the cycle after the event until it is taken. An event that arrives while
the held event is not being taken in the same cycle is lost in the same way,
and ``ecc_lost`` saturates at 255. Only ``rst_n`` clears the count.

REPAIR packets
~~~~~~~~~~~~~~

The REPAIR writer takes a packet only once ``repair_ready`` is high. It turns
each entry, in order, into a WRITE from ``RB_SRC_PACKET``, and skips an entry
whose macro index is at or above ``num_macros`` without a bus request. After
the last entry it waits for the response of every WRITE and then, if
``ack_req`` is set or an entry was skipped, sends the ACK with the counts of
written and skipped entries. The next REPAIR packet is taken only after that.

MBIST and redundancy analysis
-----------------------------

The MBIST unit holds one March program and one engine for every group of 32
macros. Engine e serves macros 32e to 32e + 31, so there are
``ceil(num_macros / 32)`` engines, and every engine has its own redundancy
analyzer. An MBIST packet selects engines and macros, optionally loads a new
program, and starts a run on every selected engine at once. Each run ends
with MBIST_RESULT packets, and, in serial mode, each tested macro also gets a
repair analysis whose repair word can be written to the macro on the repair
bus.

MBIST packet
~~~~~~~~~~~~

Word 0 is the command and word 1 the macro mask. With ``load`` set, the
program follows in words 2 and up, one word per element.

===== ======= ================ ============================================
Word  Bits    Field            Meaning
===== ======= ================ ============================================
0     15:0    engine_mask      Bit e starts engine e. Bits of engines that
                               do not exist are ignored
0     16      serial           1: one macro at a time, raw, with analysis.
                               0: all selected macros in parallel
0     17      repaired         Parallel mode only. 1: through the repair
                               steering. 0: raw array, spares included
0     18      apply            Serial mode only. Write every repair found to
                               the macro on the repair bus
0     19      load             Load the program carried in words 2 and up
0     23:20   elements_minus1  Elements in the program minus one (with
                               ``load``)
1     31:0    macro_mask       Bit k selects macro 32e + k in every started
                               engine e. Bits of macros that do not exist are
                               ignored
2+j   31:0    element j        See below (with ``load``)
===== ======= ================ ============================================

Unlisted bits are ignored. The payload length must be 2 without ``load`` and
``3 + elements_minus1`` with it. A packet of any other length changes nothing
and is answered with ERROR REFUSED.

======= ============ =================================================
Bits    Field        Meaning
======= ============ =================================================
0       down         Address order. 0: ascending, 1: descending
3:1     ops_minus1   Operations per address minus one. 6 and 7 count as 5
5:4     background   ``cpn_bg_e``: solid, checkerboard, row stripe,
                     column stripe
6       polarity     Inverts the background
19:8    ops          Operation k in bits ``9 + 2k`` and ``8 + 2k``:
                     0 r0, 1 r1, 2 w0, 3 w1
======= ============ =================================================

The program is kept until the next packet with ``load``. After ``rst_n`` the
program is empty, and a run of the empty program tests nothing and passes
every macro. A packet with ``load`` that starts no engine (``engine_mask``
naming no existing engine) only replaces the program.

When a packet waits
~~~~~~~~~~~~~~~~~~~

The unit holds the dispatcher at the first word of an MBIST packet, so the
packets behind it wait too, until all of the following hold:

* ``repair_ready`` was already high in the cycle before,
* with ``load`` set, every engine and every analyzer is idle, so the program
  never changes under a running engine,
* without ``load``, every engine the packet starts is idle, and the other
  engines may go on running,
* the ACK or ERROR of the previous MBIST packet has been handed on.

An engine is busy from the start of a run until the last MBIST_RESULT of the
run has been handed to the response path, with any analysis and repair write
before it. A packet that starts engine 0 while engine 1 runs is therefore
applied at once, and a packet that loads a program waits for both.

With ``ack_req`` set, the ACK is sent when the run starts, in the cycle after
the last payload word is taken. A packet that only loads the program is
answered when the program has been written.

Running the program
~~~~~~~~~~~~~~~~~~~

The engine broadcasts one operation per cycle. For each element in program
order, it visits every address in the element's order and carries out the
element's operations on each address, in order, before it moves on. There
are no idle cycles between operations, addresses or elements of one run of
one macro set. Operation rX or wX is sent with the element's background and
with ``polarity`` inverted when X is 1. The wrapper computes the cell data
from them (Memory wrapper and repair, MBIST access).

=========== ============= ==================== ===================================
Mode        Wrapper mode  Addresses            Macros
=========== ============= ==================== ===================================
Parallel    raw or        0 to N - 1, N the    Every selected macro at once. A
            repaired      largest count among  macro ignores the addresses past
                          the selected macros  its own count
Serial      raw           0 to N - 1 of the    One selected macro at a time, in
                          macro under test     increasing index order
=========== ============= ==================== ===================================

A macro's address count is D + S_r x X in raw mode and D in repaired mode.
With ascending order the addresses run from 0 to N - 1, with descending
order from N - 1 to 0. An element of k operations therefore takes k x N
cycles.

Before a macro set starts, the engine selects it (``bist_sel``) and clears its
sticky fail. After the last operation it waits until the last fail report
has arrived, and then reads the sticky fails. In serial mode the engine then
hands the macro to the analyzer, waits for its outcome
and any repair write, reports the macro, and only then selects the next
macro.

MBIST_RESULT packet
~~~~~~~~~~~~~~~~~~~

Every MBIST_RESULT has a payload of four words. A parallel run of an engine
sends one packet. A serial run sends one packet per selected macro, in macro
order. A run whose macro mask selects no existing macro of the engine sends
one packet with no macro. The last packet of a run has ``last`` set.

===== ======= =============== =============================================
Word  Bits    Field           Meaning
===== ======= =============== =============================================
0     3:0     engine          Engine index
0     4       serial          Copied from the command
0     5       repaired        Copied from the command (zero in serial mode)
0     6       apply           Copied from the command (zero in parallel mode)
0     7       last            Last packet of this engine's run
0     16:8    macro           Serial: global index 32e + k of the macro
                              reported. Parallel, and with no macro: zero
0     17      analyzed        Serial: the packet carries an analysis
0     18      repairable      Serial: the macro is repairable (also when it
                              has no fail)
0     19      applied         Serial: the repair word was written
0     20      overflow        Serial: unrepairable because the fail table
                              overflowed
1     31:0    fail            Bit k: macro 32e + k failed. Parallel: every
                              selected macro. Serial: only the macro
                              reported
2     31:0    repair_lo       Serial: repair word bits 31:0 of a
                              repairable macro. Zero for an unrepairable
                              macro, in parallel mode and with no macro
3     31:0    repair_hi       Serial: repair word bits 63:32, zero in the
                              same cases as ``repair_lo``
===== ======= =============== =============================================

MBIST_RESULT packets go to the destination in register ``CTRL``. Packets of
one engine leave in order. Packets of different engines leave in the order in
which their macros finished, and engines that finish together take turns.

Redundancy analysis
~~~~~~~~~~~~~~~~~~~

In serial mode the analyzer takes the macro's fail reports, at most one per
cycle, while the program runs. A report names a raw row and a set of failing
raw IOs. The analyzer works on (row, IO) cells, because a spare column
replaces every physical column of an IO and a spare row one physical row. A
cluster of adjacent physical cells in one row therefore falls into one or a
few neighbouring IOs and into several logical words, since each IO owns X
adjacent physical columns. Below, R = D / X is the number of logical rows, W the width, and S_r and S_c
the spare rows and columns of the macro under test. Raw row R + i is spare
row i and raw IO W + j is spare column j.

A repair chooses a set of logical rows for the spare rows and a set of
logical IOs for the spare columns. It is valid when every logical cell,
after row remap and column substitution, reads a physical cell without a
fail. So a fail in a spare counts only where the repair reads through it:

* a fail at a logical row and IO must lie in a repaired row or a repaired IO,
* a fail in spare column j at logical row r matters when j is used and r is
  not repaired,
* a fail in spare row i at logical IO k matters when i is used and k is not
  repaired,
* a fail where spare row i crosses spare column j matters when both are
  used.

The analyzer keeps its fail table in flops. With S_r and S_c here the largest
spare counts among the configuration's geometries, it has a row table of
S_r + 2 S_c S_r entries (row address, must-repair flag, failing IOs as bits
over the IO table, failing spare columns) and an IO table of S_c + 2 S_r S_c
entries (IO index, must-repair flag, count of failing rows, spare rows that
fail in this IO), plus per spare a count and an unusable flag, and a bit for
every crossing of a spare row and a spare column. The rules applied as each
report arrives are:

* A logical row becomes a must-repair row when the logical IOs recorded in
  its entry and those of the report are more than S_c. The report that makes
  it one and every later report in it record no logical IO.
* A logical IO recorded in more than S_r logical rows is a must-repair IO,
  and a spare column failing in more than S_r logical rows is unusable. A
  must-repair IO or unusable spare column counts no further rows.
* A report in a logical row without an entry creates one only when the row
  is a must-repair row, when one of its logical IOs is not a must-repair IO,
  or when one of its failing spare columns is still usable, in each case
  after this report is counted. An unusable spare column therefore holds at
  most S_r row entries, and they stay in the table.
* A spare row failing in more than S_c logical IOs is unusable. A report in
  a spare row is judged as a whole. If its logical IOs, with those already
  recorded for the spare row, are more than S_c, the spare row becomes
  unusable and none of them is recorded. Otherwise they are all recorded in
  the IO table. A report in an unusable spare row records only the spare
  columns it fails in.
* A report that needs a row or IO entry when its table is full marks the
  table as overflowed.

Any repairable macro fits these tables, so an overflow means the macro is
unrepairable. Such a result has ``overflow`` set.

When the program ends, the analyzer searches depth-first over the spare-row
choices, one node per cycle. It branches on rows only: once the repaired rows
and the spare rows used are fixed, the IOs that need a spare column are
determined (the IOs failing in rows left unrepaired, every must-repair IO,
and every IO failing in a used spare row), so columns need no branching. The
nodes are: no repaired row, every row entry alone on either spare row, and
every pair of row entries on both spare rows. A node is a valid repair when
it contains every must-repair row, uses no unusable spare row, and has at
least as many usable spare columns as IOs to replace. A spare column j is usable at a node when it is
not unusable, every logical row it fails in is repaired, and it crosses no
failing cell of a used spare row. The search stops at the first valid node.
It visits at most 1 + S_r N + N (N - 1) / 2 nodes when S_r is 2 and 1 + N
when S_r is 1, with N the number of row entries in use. With the largest
table (2 spare rows, 4 spare columns, N = 18) that is 190 nodes. A search
that finds no valid node, or an overflowed table, gives "unrepairable".
Because the nodes cover every choice of spare rows, the analyzer finds a
repair whenever one exists.

Result word
~~~~~~~~~~~

For a repairable macro the analyzer builds a repair word (Memory wrapper and
repair, Repair word):

* a used spare row i has ``row[i] = {en: 1, row}`` with the logical row it
  replaces,
* each IO to replace takes a usable spare column, lowest column first, as
  ``col[j] = {en: 1, io}``,
* an unused spare that has a fail in a cell the repair would read through it
  (for a spare column, a fail in an unrepaired logical row or in a used spare
  row, and for a spare row, a fail in an unreplaced logical IO or in a used
  spare column) is marked bad, ``en`` clear and the index all ones,
* every other field is zero.

A macro without a fail is repairable with a word of zero. Different
analyzers may choose different valid repairs, and a checker must accept any
valid repair with the same repairability.

With ``apply`` set, the word of each macro that failed and is repairable is
written with a WRITE from ``RB_SRC_BIRA``, and ``applied`` is set once the
bus has granted it. A macro without a fail or an unrepairable macro is not
written. Every unrepairable macro raises ``irq_unrepairable``.

Repair loader and scrub
-----------------------

After every release of ``rst_n`` the repair loader reads the repair image from
the OTP array, decodes and checks it, and writes every macro's repair word
with a LOAD on the repair bus. Until it has finished, ``repair_ready`` is low,
the repair bus grants only the loader, and REPAIR and MBIST packets wait.
``STATUS.BOOT`` gives the outcome.

OTP read port
~~~~~~~~~~~~~

The loader reads the image at boot and, in the flight build, at every scrub
pass, one word per request, from address 0 up to its last word. A request is taken when ``otp_req_valid`` and
``otp_req_ready`` are both high, and ``otp_req_addr`` is held with the valid
until then. The OTP answers every request with one ``otp_rsp_valid`` pulse
carrying the word, in request order and at any latency.

The response has no ready, so the loader keeps at most eight words
outstanding, counting both requests not yet answered and words received but
not yet passed to its decoder. With an OTP that takes one request every four
cycles, the loader therefore never slows the load as long as each response
arrives within 30 cycles of the cycle in which its request was taken. A slower
OTP only makes the load longer.

``otp_req_valid`` is low while ``rst_n`` is low and up to the third rising
edge of ``clk`` after its release, and the first request is offered in the
cycle that ends at the fourth. The OTP must drop the requests that are
outstanding when ``rst_n`` is asserted, so that no response arrives after the
release for a request made before it.

Image format
~~~~~~~~~~~~

The image is stored exactly as a REPAIR packet with RS at t = 16 would be sent
on the port: two header words, then the body (payload and CRC-32 word) cut
into codewords as described in Packets, Reed-Solomon framing. With M =
``num_macros``, the payload has 2M words. Payload word 2m holds bits 31:0 and
word 2m + 1 bits 63:32 of the repair word of macro m.

============ ==============================================================
OTP words    Contents
============ ==============================================================
0 and 1      Header words, read and ignored
2 and up     ``ceil((2M + 1) / 55)`` codewords, each of up to 55 data words
             followed by eight parity words. Only the last is shorter
============ ==============================================================

The image has ``2 + (2M + 1) + 8 x ceil((2M + 1) / 55)`` words. At M = 512
the body has 1,025 words in 19 codewords (18 of 55 data words and one of 35),
and the image has 2 + 1,025 + 152 = 1,179 words.

The stored header words are not checked, because a single bad bit in them
would otherwise reject the image at every boot. The loader uses a header built
from constants and the configuration instead, and the CRC-32 word of the image
must be the CRC-32 over that header and the payload (Packets, CRC-32). You
should store the same header in words 0 and 1, so that the image is a valid
REPAIR packet.

============ =============================================
Field        Value
============ =============================================
sync         0xC5
type         REPAIR (0x3)
rs           1
t_minus1     15
ack_req      0
length       2M
seq          0
reserved     Zero, both fields
crc8         CRC-8 of the header, as for every packet
============ =============================================

At M = 512 the header words are 0xC53F8400 and 0x00000048. At M = 8 they are
0xC53F8010 and 0x000000A0.

Check and load
~~~~~~~~~~~~~~

The loader passes the body through its own RS decoder and writes the decoded
payload to its image RAM, one 64-bit word per macro. The image is clean when
every codeword is correctable and the decoded CRC-32 word matches. Otherwise
it is bad, and nothing of it reaches a macro.

For a clean image the loader then sends one LOAD from ``RB_SRC_LOADER`` for
each macro, in the order 0 to M - 1, carrying the macro's word with ``io``
zero. It offers one LOAD per cycle and holds it until granted. Since no other
source is granted before ``repair_ready``, the LOADs are granted in M
consecutive cycles.

============ ========================== =============== ===============================
Image        Repair words               ``boot_status`` Interrupt
============ ========================== =============== ===============================
Clean        Written by LOAD            1 (clean)       None
Bad          Left zero, no LOAD is sent 2 (bad image)   Sets ``IRQ_STATUS.UNCORRECTABLE``
                                                        once
============ ========================== =============== ===============================

A bad image is not counted in the error counters, which count packets.

``boot_status`` is 0 while the load runs. With a clean image,
``repair_ready`` rises and ``boot_status`` becomes 1 in the cycle after the
response to the last LOAD is on the repair bus. Every repair word and the
steering of every macro therefore show the image by the time you see
``repair_ready`` high. With a bad image, ``repair_ready`` rises and
``boot_status`` becomes 2 as soon as the last codeword has been decoded, at
the same edge as the uncorrectable event. In both cases ``repair_ready`` then
stays high until the next reset, so MBIST and REPAIR packets can go ahead and
the part can still be tested and repaired from the ground after a bad image.

With the OTP taking one request every four cycles, the load ends about
``4 x words + L + 2t + W + 6 + M + 3 + 2K`` cycles after the release, where L
is the OTP response latency, W the port words of the last codeword and K the
repair bus depth (Memory wrapper and repair, Repair bus). The requirements
allow 6,000 cycles for 512 macros.

Reset during the load
~~~~~~~~~~~~~~~~~~~~~

A reset stops the load at once. The repair registers are reset with it, so
LOADs already carried out are undone. After the release the loader starts
again from OTP word 0, and ``repair_ready`` stays low until the new load ends.

Repair scrub
~~~~~~~~~~~~

In the flight build the loader checks every repair register against the OTP
image at the interval set in ``SCRUB_INTERVAL``. Each check is a scrub pass,
and a pass has three steps:

1. Read. The loader reads the whole image again, at the OTP's rate and
   exactly as at boot (OTP read port, Image format). It decodes the image,
   writes it to its image RAM and checks the CRC-32 against the header built
   from the configuration (Check and load).
2. Compare. With a clean image, the loader sends a READ from
   ``RB_SRC_LOADER`` for every macro, in the order 0 to M - 1. When the
   response to the READ of macro m shows modified clear and a word that
   differs from image word m, the loader sends a RESTORE of macro m carrying
   the image word. The RESTOREs are sent in macro order, each after the
   response to its READ, mixed with the later READs. With a bad image this
   step is skipped.
3. Commit. The loader sends one COMMIT to every macro, in the order 0 to
   M - 1, with a clean or a bad image alike. The first COMMIT is offered
   once every READ has been answered and every RESTORE has been granted.

The pass ends in the cycle after the response to the last COMMIT is on the
repair bus. In that cycle ``SCRUB_STATUS.BUSY`` falls, ``SCRUB_STATUS.LAST``
shows the outcome, ``SCRUB_STATUS.PASSES`` advances, and every entry of the
soft-repair table is freed (Soft repair from ECC events, Counter table).

====== ========================================== ==================================== =====================
Image  Repair words                               Interrupt                            ``SCRUB_STATUS.LAST``
====== ========================================== ==================================== =====================
Clean  RESTORE of every unmodified macro whose    ``IRQ_STATUS.SCRUB_MISMATCH`` for    1
       word differs                               every applied RESTORE
Bad    Unchanged, no READ or RESTORE is sent      ``IRQ_STATUS.UNCORRECTABLE`` once    2
====== ========================================== ==================================== =====================

A bad image at a scrub pass changes neither ``STATUS.BOOT`` nor
``repair_ready``, and it is not counted in the error counters. The next pass
starts at the usual interval and reads the image again. Note that the scrub
also runs after a bad image at boot, so the first clean pass restores every
macro that nothing else has written.

``SCRUB_STATUS.APPLIED`` is set from the cycle in which ``repair_ready``
rises with ``STATUS.BOOT`` = 1, or from the cycle after the end of the first
pass that read a clean image, and stays set until ``rst_n``. Macros must stay
out of functional use until it is set (Memory wrapper and repair, Functional
access), and soft repair takes no action before it (Counter table). Once a
clean image has been applied, a word can differ from the image only after an
upset of two of its three copies. The RESTORE then puts back the steering
that the macro's data was written with, but words written while the steering
was wrong are not recovered.

A RESTORE whose response shows modified clear has been applied. Every applied
RESTORE sets ``IRQ_STATUS.SCRUB_MISMATCH`` and advances
``SCRUB_MISMATCH.COUNT``, and when the count was zero, ``SCRUB_MISMATCH.FIRST``
takes the macro index. A RESTORE answered with modified set was not applied,
because another writer reached the macro after its READ, and it is not
counted. A RESTORE answered with ``RB_ALREADY`` found the macro under MBIST.
It is not applied or counted either, and the next pass, finding the word
still different, sends it again.

Interval
~~~~~~~~

``SCRUB_INTERVAL`` is in cycles of ``clk``. Zero turns the scrub off, and any
value from 1 to 0xFFFFFFFF (about 13.4 s at 320 MHz) sets the time between
the end of one pass and the start of the next. The interval is counted from
the cycle in which ``repair_ready`` rises, from the cycle in which a pass
ends and from the cycle after a write that lowers ``SCRUB_INTERVAL``. When it has
counted I = ``SCRUB_INTERVAL`` cycles, the next pass starts. The count stops
at 0xFFFFFFFF and does not wrap.
If E is the first cycle in which ``repair_ready`` is high, or the first cycle
in which ``SCRUB_STATUS.BUSY`` is low after a pass, ``BUSY`` is high from
cycle E + I + 1 and the first OTP request of the pass (address 0) is offered
in cycle E + I + 2. Passes never overlap.

The count is compared with the register in every cycle. A write that lowers
the interval, from one nonzero value to a smaller nonzero value, restarts
the count. After such a write, carried out by the register file in cycle w
(on APB, the first cycle of the access phase), the next pass starts with
``BUSY`` high from cycle w + I + 2, I being the new value. Any other write
keeps the count, so a write that turns the scrub on, or raises the interval,
with a value at or below the count already reached starts a pass at once. A
write of zero keeps further passes from starting. A pass that has started
always runs to its end, and a write in the cycle in which the old value is
reached does not stop that pass from starting.

Two COMMITs to one macro in consecutive passes are therefore always more
than I cycles apart, I being the value in force when the second pass starts.
With the system's memory scrub rewriting every word within I cycles, a spare
column is full when reads switch to it (Memory wrapper and repair, Soft
repair). Before you lower ``SCRUB_INTERVAL``, you must make the system's
memory scrub fast enough for the new value. The restart then leaves at least
I cycles of the faster memory scrub before the next COMMIT.

Length of a pass and share of the repair bus
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The loader offers at most one request per cycle. Because the repair bus
serves its sources round robin, a request of any other source is granted at
most four cycles after it is first offered, whatever the loader offers, and
the scrub never holds back REPAIR packets, analyzer results, soft repair or
register reads for longer.

With M macros, the OTP taking one request every four cycles and answering
within L cycles, and every macro restored, a pass takes at most about

    ``4 x words + L + 2t + W + 3M + 4K + 40``

cycles, where words, t and W are as in Check and load and K is the repair bus
depth. At M = 512 and L = 4 that is at most 6,500 cycles while no other source
uses the repair bus. If all four other sources request in every cycle, the
loader has one grant in five, and a pass takes at most 12,800 cycles.
``make test`` measures the pass with every macro restored (``test-loader``,
case ``loader_scrub_restore_all_512``).

Requests that meet a pass
~~~~~~~~~~~~~~~~~~~~~~~~~

The scrub's requests take effect in grant order like every other request on
the repair bus. A macro written by a REPAIR packet, an analyzer result or
soft repair has modified set, and it keeps that flag until the next
``rst_n``, so every later pass leaves its word alone. The table gives the
outcome when another request for the same macro m meets a pass.

======================================= ============================================ ==================================================
Other request for macro m               Granted                                      Outcome
======================================= ============================================ ==================================================
WRITE (REPAIR packet, analyzer with     Before the scrub's READ of m                 The READ shows modified set and no RESTORE is
apply) or ADD_COLUMN                                                                 sent. The word is the one written
Same                                    Between the READ and the RESTORE of m        The RESTORE finds modified set, changes nothing
                                                                                     and is not counted. The word is the one written
Same                                    After the RESTORE of m                       The restore is counted, and the word written
                                                                                     then replaces the restored one
ADD_COLUMN                              Before the COMMIT of m in this pass          This COMMIT ages the new spare, and the COMMIT of
                                                                                     the next pass switches reads to it
ADD_COLUMN                              After the COMMIT of m in this pass           The next pass ages the spare, and the pass after
                                                                                     it switches reads
READ from ``REPAIR_SEL``                Any time                                     Returns the state left by the requests granted
                                                                                     before it
MBIST run with ``bist_active[m]`` high  When the RESTORE of m executes               The RESTORE answers ``RB_ALREADY``, changes
                                                                                     nothing and is not counted. The next pass sends
                                                                                     it again
Write of ``SCRUB_INTERVAL``             Any time                                     The pass runs to its end. The new value applies
                                                                                     to the count that starts when the pass ends
Write of ``SOFT_THRESHOLD``             Any time                                     Applies to the events the table takes after the
                                                                                     write ends. An event taken in the cycle of the
                                                                                     write uses the old value
Event taken by the soft-repair table    In the cycle in which the pass ends          The event is applied first, and may queue an
                                                                                     ADD_COLUMN. Then every entry is freed
======================================= ============================================ ==================================================

An MBIST run uses the repair bus only for the WRITEs of an analyzer with
apply, and otherwise a run during a pass behaves as its WRITEs in the table.

Reset during a pass
~~~~~~~~~~~~~~~~~~~

``rst_n`` ends a pass at once, as it ends the boot load (Reset during the
load). The repair registers, the scrub and soft-repair registers and the
soft-repair table are reset, the boot load starts again from OTP word 0, and
the interval is counted again from the rise of ``repair_ready``.

Ground build
~~~~~~~~~~~~

The ground build has no scrub and no soft repair. The loader sends no READ,
RESTORE or COMMIT, ``SCRUB_INTERVAL`` and ``SOFT_THRESHOLD`` can be written
and read but have no effect, ``irq_scrub_mismatch`` stays low, nothing takes
the wrappers' ECC events, and the registers from ``SCRUB_STATUS`` to
``ECC_LOST`` read zero.

Soft repair from ECC events
---------------------------

In the flight build, soft repair collects the physical-column ECC events that
the wrappers hold (Memory wrapper and repair, ECC events), counts them per
macro and physical column, and sends an ADD_COLUMN from ``RB_SRC_SOFT`` for a
column whose count reaches ``SOFT_THRESHOLD``. The ADD_COLUMN starts the
two-step repair of the column's IO (Memory wrapper and repair, Soft repair),
and the COMMITs of the next two scrub passes complete it.

Collecting events
~~~~~~~~~~~~~~~~~

The wrappers are grouped eight to a collector stage, and the stages form a
tree of L levels (L = 1 up to 8 macros, 2 up to 64 and 3 up to 512). Each
stage holds one event and takes from its inputs round robin, so no wrapper
is starved, and the table takes at most one event per cycle. While the
ADD_COLUMN queue has room, an event held by a wrapper is taken within 8^L
cycles (512 cycles at 512 macros), whatever the other wrappers do.

An event that arrives at a wrapper whose held event is not taken in that
cycle is lost (ECC events). Soft repair counts the events it takes in
``ECC_EVENTS`` and the events lost at every wrapper in ``ECC_LOST``. Once no
event has arrived for 8 x 8^L cycles (4,096 cycles at 512 macros), every
event accepted at a wrapper (``valid`` high and a bit below W) is in exactly
one of the two counts. The wait covers the events still held by the wrappers
and the collector after a storm, each taken at one per cycle, or one per five
cycles while ADD_COLUMNs hold the table.

Counter table
~~~~~~~~~~~~~

The table has 16 entries, each with a macro, a physical column and an 8-bit
count, and it handles the events in the order the collector delivers them.
With T = ``SOFT_THRESHOLD``, an event for column c of macro m does the first
of the following that applies:

1. If T is zero, or ``SCRUB_STATUS.APPLIED`` is clear, the event is counted
   in ``ECC_EVENTS`` and the table does not change. Before a clean image has
   been applied the wrappers hold words that are not repaired, so their
   events would start repairs that the image already holds.
2. If an entry holds (m, c), its count goes up by one.
3. If an entry is free, the lowest free entry takes (m, c) with a count of
   one.
4. Otherwise the table is full. Every count goes down by one, entries whose
   count reaches zero are freed, and the event is dropped and counted in
   ``SOFT_COUNTS.DROPPED``.

When the count of an entry reaches T or more in step 2 or 3, soft repair
queues an ADD_COLUMN of macro m for IO ``c / X`` (X the macro's column mux)
and frees the entry, so a count never passes T and never wraps. For a spare
column in use, ``c / X`` is W + j, which the wrapper answers with "no spare".
After a write that lowers T, an entry that already holds T or more events
queues its ADD_COLUMN at its next event. Because step 4 drops the event and
lowers 16 counts at once, a column that brings more than one in 17 of the
events the table takes between two clears is never dropped by it.

Every entry is freed at the end of every scrub pass, clean or bad. Events
still held by a wrapper or the collector at that moment are counted afresh
after it, and ADD_COLUMNs already queued are still sent.

ADD_COLUMN and its answer
~~~~~~~~~~~~~~~~~~~~~~~~~

The queue holds four ADD_COLUMNs, sent in order, each held until granted.
While it is full the table takes no events, and they wait in the collector
and the wrappers. The table entry was freed when the ADD_COLUMN was queued,
whatever the answer.

=================== ===========================================================================
Answer              Effect
=================== ===========================================================================
``RB_OK``           ``SOFT_COUNTS.ADDED`` goes up by one
``RB_ALREADY``      ``SOFT_COUNTS.ALREADY`` goes up by one. Nothing else changes
``RB_NO_SPARE``     ``SOFT_COUNTS.NO_SPARE`` goes up by one, ``IRQ_STATUS.UNREPAIRABLE`` and
                    ``SOFT_STATUS.NO_SPARE`` are set, and ``SOFT_STATUS.MACRO`` and
                    ``SOFT_STATUS.COLUMN`` take the macro and the physical column
=================== ===========================================================================

The wrapper never takes a spare column recorded as bad (disabled, IO all
ones), so a macro whose analyzer result marked a spare bad answers "no spare"
once its other spares are taken.

A ``SOFT_THRESHOLD`` of zero turns soft repair off from the next event on.
Events are still taken and counted, and ADD_COLUMNs already queued are still
sent. ``rst_n`` clears the table, the queue, the collector and every count,
and an ADD_COLUMN that was granted before the reset is undone with the repair
registers.

Registers, TAP and mailbox
--------------------------

``cpn_regs`` is one register file for software and the test host. The flight
build reaches it through APB4, the ground build through the TAP. Each access
is a single 32-bit word, and one access is handled at a time. The mailbox
inside it carries whole packets between the register interface and the packet
path, so the register interface can act as a second packet source.

Register map
~~~~~~~~~~~~

Offsets are in words. The APB byte address is four times the offset, and the
TAP register-access address is the same byte address. Bits not listed read as
zero and are ignored on write. A write to a read-only (RO) register changes
nothing, and an access to an address that is not listed reads zero. Both are
answered with an error (``pslverr`` on APB, the error flag on the TAP).

====== ================== ====== ==============================================================
Offset Register           Access Contents
====== ================== ====== ==============================================================
0x00   ``ID``             RO     ``CFG.idcode``
0x01   ``CTRL``           RW     Response RS and t, result route, network owner
0x02   ``SCRUB_INTERVAL`` RW     Cycles of ``clk`` between repair-scrub passes, zero for none
0x03   ``SOFT_THRESHOLD`` RW     Bits 7:0, corrections of one physical column that start a soft repair, zero for none
0x04   ``PORT_CTRL``      RW     Bit 0 ``ABORT``, see Port abort
0x05   ``STATUS``         RO     Boot, network, MBIST, mailbox and logic BIST status
0x06   ``STICKY_LO``      RO     Sticky fail of hosts 31 to 0
0x07   ``STICKY_HI``      RO     Sticky fail of hosts 63 to 32
0x08   ``SEQ``            RO     Expected sequence number of the port (15:0) and the mailbox (31:16)
0x09   ``MBIST_BUSY``     RO     Bit e set while MBIST engine e runs, bits 15:0
0x0A   ``WRAP_ERR_LO``    RO     Sticky wrapper-error flag of hosts 31 to 0
0x0B   ``WRAP_ERR_HI``    RO     Sticky wrapper-error flag of hosts 63 to 32
0x0C   ``IRQ_STATUS``     RW1C   Interrupt status
0x0D   ``IRQ_ENABLE``     RW     Interrupt enables, same bit positions
0x11   ``ERR_HEADER``     RC     Error counter of cause HEADER
...    ...                RC     One counter at 0x10 + cause code, for every cause from 0x1 to 0xA
0x1A   ``ERR_ABORTED``    RC     Error counter of cause ABORTED
0x20   ``REPAIR_SEL``     RW     Bits 8:0, macro index. A write starts a repair-register read
0x21   ``REPAIR_FLAGS``   RO     Outcome of the repair-register read
0x22   ``REPAIR_LO``      RO     Voted repair word, bits 31:0
0x23   ``REPAIR_HI``      RO     Voted repair word, bits 63:32
0x28   ``MBX_IN_DATA``    WO     Appends one word to the incoming packet
0x29   ``MBX_IN_CTRL``    WO     Bit 0 ``OFFER``, bit 1 ``CLEAR``
0x2A   ``MBX_IN_STATUS``  RO     Incoming mailbox state
0x2C   ``MBX_OUT_DATA``   RO     Reading takes the next word of the waiting responses
0x2D   ``MBX_OUT_STATUS`` RW1C   Outgoing mailbox state
0x30   ``SCRUB_STATUS``   RO     Repair-scrub state and the outcome of the last pass
0x31   ``SCRUB_MISMATCH`` RC     Registers restored by the scrub, and the first of them
0x32   ``SOFT_STATUS``    RW1C   Last "no spare" answer to soft repair
0x33   ``SOFT_COUNTS``    RC     Answers to ADD_COLUMN, and events dropped by a full table
0x34   ``ECC_EVENTS``     RC     ECC events taken by soft repair
0x35   ``ECC_LOST``       RC     ECC events lost at the wrappers
====== ================== ====== ==============================================================

RW1C bits are cleared by writing one. RC counters are cleared by a write of
any value. WO registers read as zero.

============================ ====== ============ =====================================================
Field                        Bits   Reset        Meaning
============================ ====== ============ =====================================================
``CTRL.RESP_RS``             0      0 (ground)   Responses carry RS. Reads one in the flight build, where writes to it are ignored
``CTRL.RESP_T``              8:4    16           t of response RS, 1 to 16
``CTRL.RESULT_ROUTE``        12     0            Destination of FAIL_LOG, MBIST_RESULT and a run's LBIST_RESULT: 0 port, 1 mailbox
``CTRL.NET_OWNER``           13     0            Source that owns the scan network: 0 port, 1 mailbox
``STATUS.REPAIR_READY``      0      0            The boot load has ended
``STATUS.BOOT``              2:1    0            0 load running, 1 image clean and applied, 2 image bad (repair words left zero)
``STATUS.NET_DRAINED``       3      0            The scan network has drained
``STATUS.MBIST_BUSY``        4      0            Some MBIST engine runs
``STATUS.MBX_OVERFLOW``      5      0            Same as ``MBX_OUT_STATUS.OVERFLOW``
``STATUS.LBIST_RUN``         6      0            A logic BIST run is in progress
``STATUS.WRAPPER_ERROR``     7      0            Some host's sticky wrapper-error flag is set (Core wrappers)
``IRQ_*.UNREPAIRABLE``       0      0            Unrepairable memory (BIRA result or soft repair with no spare)
``IRQ_*.UNCORRECTABLE``      1      0            Uncorrectable packet or OTP image (RS or CRC failure)
``IRQ_*.SCRUB_MISMATCH``     2      0            The repair scrub restored a register
``REPAIR_FLAGS.DONE``        0      0            The read has ended and the fields below are valid
``REPAIR_FLAGS.MODIFIED``    1      0            The macro's modified flag
``REPAIR_FLAGS.DISAGREE``    2      0            The three copies of the repair register disagreed
``REPAIR_FLAGS.BUSY``        3      0            A read is under way
``REPAIR_FLAGS.STATUS``      5:4    0            0 OK, 3 no such macro
``REPAIR_FLAGS.PENDING``     11:8   0            Pending bit of spare columns 3 to 0 (Soft repair)
``REPAIR_FLAGS.AGED``        15:12  0            Aged bit of spare columns 3 to 0
``MBX_IN_STATUS.LEVEL``      8:0    0            Words in the incoming packet, 0 to 256
``MBX_IN_STATUS.BUSY``       16     0            The packet is offered and not yet wholly taken by the framer
``MBX_IN_STATUS.OVERRUN``    17     0            A word was refused because the packet already held 256 words
``MBX_OUT_STATUS.LEVEL``     8:0    0            Words of whole responses waiting, 0 to 256
``MBX_OUT_STATUS.PACKETS``   23:16  0            Whole responses waiting
``MBX_OUT_STATUS.OVERFLOW``  31     0            A response to the mailbox was dropped (RW1C)
``SCRUB_STATUS.BUSY``        0      0            A scrub pass runs
``SCRUB_STATUS.LAST``        2:1    0            Outcome of the last pass ended: 0 none yet, 1 clean image, 2 bad image
``SCRUB_STATUS.APPLIED``     3      0            A clean repair image has been applied, at boot or by a pass
``SCRUB_STATUS.PASSES``      31:16  0            Passes ended since reset, stops at 0xFFFF
``SCRUB_MISMATCH.COUNT``     15:0   0            Applied RESTOREs since the last clear, stops at 0xFFFF
``SCRUB_MISMATCH.FIRST``     24:16  0            Macro of the first applied RESTORE since ``COUNT`` was zero
``SOFT_STATUS.NO_SPARE``     0      0            Soft repair got a "no spare" answer (RW1C)
``SOFT_STATUS.MACRO``        12:4   0            Macro of the last "no spare" answer
``SOFT_STATUS.COLUMN``       27:16  0            Physical column of the last "no spare" answer
``SOFT_COUNTS.ADDED``        7:0    0            ADD_COLUMNs answered ``RB_OK``, stops at 255
``SOFT_COUNTS.ALREADY``      15:8   0            ADD_COLUMNs answered ``RB_ALREADY``, stops at 255
``SOFT_COUNTS.NO_SPARE``     23:16  0            ADD_COLUMNs answered ``RB_NO_SPARE``, stops at 255
``SOFT_COUNTS.DROPPED``      31:24  0            Events dropped by a full table, stops at 255
``ECC_EVENTS``               31:0   0            Events taken from the wrappers, stops at 0xFFFFFFFF
``ECC_LOST``                 31:0   0            Events lost at the wrappers, stops at 0xFFFFFFFF
============================ ====== ============ =====================================================

Every other register resets to zero, except ``ID``, and the read-only
registers show their inputs from the first cycle after reset.

A ``CTRL`` write whose ``RESP_T`` is outside 1 to 16 changes nothing and is
answered with an error. ``RESP_RS`` and ``RESP_T`` apply to responses that
the response framer starts after the write is answered. A response already
started keeps its coding, and while the egress port is stalled such a response
can leave well after the write, so the coding of responses switches once, in
response order, at some point after the write. ``RESULT_ROUTE`` applies to
every FAIL_LOG, MBIST_RESULT and run's LBIST_RESULT whose packet is started
after the write, and a packet already started goes to its old destination.

A ``NET_OWNER`` write takes effect at one point in the order in which packets
of both sources were accepted. Every STREAM, CONFIG and LBIST before that
point is judged under the old owner, and every one after it under the new
owner. The point lies after every packet whose ACK or ERROR left before the
write was issued, and before every packet whose last word was taken at the
test port, or whose ``OFFER`` was written, after the write was answered. A
packet in between, accepted but still waiting in the packet buffer when the
write arrives, can fall on either side. A model must therefore accept either
outcome for such a packet, but never an old-owner outcome after a new-owner
outcome. A pattern that the old owner has partly sent is abandoned as
described in Pattern abort, so the new owner always starts a new pattern. A
logic BIST run in progress ends as described in Abort under Logic BIST.

Every write that changes ``NET_OWNER`` counts, even one that a later write
reverses before its point is reached. Writes that fall inside one packet take
effect one after another at the same point, in the order written. The first
ends a pattern partly sent or a run in progress, and the packets after that
point are judged under the owner of the last write.

Error counters and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each error counter counts the packets dropped or refused with its cause and
stops at 0xFFFF. A write of any value clears it. When an error and the
clearing write meet in one cycle, the clear is applied first, so the counter
reads one afterwards.

The scrub and soft-repair counts follow the same rule. A write of any value
to ``SCRUB_MISMATCH``, ``SOFT_COUNTS``, ``ECC_EVENTS`` or ``ECC_LOST`` clears
every field of that register, and an event in the same cycle is counted after
the clear. ``SCRUB_MISMATCH.FIRST`` then takes the macro of that event.
``ECC_LOST`` can grow by up to M in one cycle. Writing one to
``SOFT_STATUS.NO_SPARE`` clears it and leaves ``MACRO`` and ``COLUMN``, and a
"no spare" answer in the same cycle keeps it set.

An event sets its bit in ``IRQ_STATUS``. Writing one to the bit clears it, and
when an event and the clearing write meet in one cycle the bit stays set. Each
interrupt output is the level ``IRQ_STATUS & IRQ_ENABLE`` of its bit. It is
driven from a register that is loaded at the same clock edge as the two
register bits, so it never glitches.

Repair-register read
~~~~~~~~~~~~~~~~~~~~

A write to ``REPAIR_SEL`` clears ``DONE``, sets ``BUSY`` and issues one READ of
that macro on the repair bus. When the answer arrives, ``REPAIR_LO``,
``REPAIR_HI``, ``MODIFIED``, ``DISAGREE``, ``PENDING`` and ``AGED`` are
loaded, ``BUSY`` clears and ``DONE`` is set. A spare column whose pending
bit is set still has its reads on the IO's own column. A WRITE clears the
pending bit, so before you write back a word read here, you should wait
until ``PENDING`` reads zero. The repair bus grants only the loader until ``repair_ready``,
so a read before then ends after the boot load. For a macro index at or above
``num_macros`` no READ is issued, and the read ends at once with ``STATUS``
3 and a zero word. A write to ``REPAIR_SEL`` while ``BUSY`` is set changes
nothing and is answered with an error. Reading ``REPAIR_SEL`` returns the macro
of the last read started.

Registers can read repair registers but never write them.

Port abort
~~~~~~~~~~

``PORT_CTRL.ABORT`` lets you recover the mailbox and the responses when the
port's sender or receiver has stopped in the middle of a packet. The ingress
and egress sides handle it separately.

Ingress under abort
^^^^^^^^^^^^^^^^^^^

While ``ABORT`` is set:

* the port packet being received, if its header has passed and its last word
  has not yet arrived, is dropped with the cause ABORTED and counted in
  ``ERR_ABORTED``. Its ERROR ABORTED is sent to the port once ``ABORT`` is
  cleared. A header that has only partly arrived is discarded without an
  ERROR,
* the port takes no part in arbitration, so mailbox packets pass.
  ``tp_in_ready`` (``s_axis_tready``) is held high and every port word is
  discarded, so a sender stopped in the middle of a packet is drained.

A port packet whose last word has arrived is not affected. The port's expected
sequence number does not change. When ``ABORT`` is cleared, the framer takes
the next port word as the start of a packet, so a sender that resumes in the
middle of a packet is resynchronized as after a header failure.

Egress under abort
^^^^^^^^^^^^^^^^^^

The egress port never breaks its handshake rule during an abort. On the
egress side the abort takes effect in the second cycle after the cycle in
which the register file carries out the write that sets ``ABORT``. On the
flight top that is the first cycle after the APB write, which ends at the
edge at which ``pready`` is high. It ends at the same point after the write
that clears ``ABORT``.

The word on offer in the cycle in which the abort takes effect (the held
word) stays on offer, unchanged, until the receiver takes it, however long
that takes and whether or not ``ABORT`` is cleared first. A held word taken in that same
cycle counts as taken. Every other response word to the port is discarded
behind the held word, so the response framer, the response merger and the
mailbox responses never wait for a stopped receiver.

A response is open on the port when at least one of its words has been
taken or is held, and its last word has not. The last word is the CRC word
with RS off, or the last parity word of the last codeword with RS on (the
word with TLAST on the flight top). The response open when the abort takes
effect is the cut response. Its words after the held word (or after its last
word taken, when no word is held) never leave the port. In their place the
port sends closing words, described below, so the receiver sees the cut
response end at a known point and rejects it. The closing words follow the
held word once the receiver has taken it and the response framer has
finished the cut response internally, which it does at its own rate whatever
the receiver does.

Every closing word is 0xFFFF_FFFF, except the CRC replacement on the ground
top below. Read as a header word, 0xFFFF_FFFF has the sync byte 0xFF and
nonzero reserved bits 15:8, so no header check passes on a pair of words
that holds it as the first or the second word.

The flight top closes the cut response with TLAST on a word other than the
last word its header gives, so a receiver that applies the rules of
Last-word marker drops it with the cause FRAMING and takes the word after the
TLAST as the start of the next packet:

* when two or more words of the cut response are missing, one closing word
  with TLAST follows, and the packet ends at least one word early,
* when only the last word is missing, two closing words follow, the second
  with TLAST, and the packet ends one word late.

When only header word 0 was sent, the header check fails on word 0 and the
closing word, and the receiver discards up to the TLAST of that closing word.
Because every response is RS-coded on the flight top, the receiver cannot
decode a body cut short, and the marker rule rejects the packet before its
CRC-32 is checked.

The ground top has no last-word marker, so a receiver frames a response by
the length in its header. The port completes the cut response with closing
words to exactly the number of port words its header gives (the header, the
payload, the CRC word and, with RS on, every parity word, as counted in
Packets dropped at the header):

* RS off, both header words sent: every closing word is 0xFFFF_FFFF, except
  the last one, which stands in the place of the CRC word and is the bitwise
  complement of the CRC-32 over the two header words and every payload word
  as the receiver sees them, closing words included. The receiver's CRC-32
  check therefore fails for certain.
* Only header word 0 sent: every closing word is 0xFFFF_FFFF. The header
  check fails on word 0 and the first closing word, a receiver that hunts as
  the ground ingress does finds no header in the closing words, and it
  resynchronizes at the header of the next response.
* RS on, both header words sent: every closing word is 0xFFFF_FFFF. The
  closing symbols act as symbol errors. The receiver rejects the packet,
  with an uncorrectable codeword or a CRC-32 mismatch, unless its decoder
  corrects every closing symbol back to the symbol that was cut. That is
  possible only when the closing words lie in the last codeword and at most
  t of their symbols differ from the cut ones, and the receiver then reads
  exactly the response that was cut. As with any corrupted packet, a
  miscorrection can also pass the CRC-32 by chance. If you need every cut
  response rejected for certain, clear ``CTRL.RESP_RS`` on the ground top.

What the receiver sees, by the point at which the abort takes effect:

============================================ ===============================================
Abort takes effect                           Words the receiver sees
============================================ ===============================================
No response open, no word held               Nothing from the cut, no closing word
Held word is a response's last word          That response whole, no closing word
A response open, held word not its last      The words taken, the held word, then the
                                             closing words
A response open, no word held                The words taken, then the closing words
============================================ ===============================================

This holds whatever the receiver does with ready during the abort: taking
every word, holding ready low for any time, or holding it low through the
whole abort and raising it after the clear. The receiver sees the held word
and the closing words in each case, in this order, and before any later
response.

The abort is in effect from the cycle in which it takes effect up to the
cycle before the one in which it ends. The port takes each response word from
the response framer in one cycle and offers it in the next cycle at the
earliest, and while the abort is in effect it takes a word in every cycle in
which the framer has one. Every other response to the port whose first word
the port has not offered by the cycle in which the abort takes effect is
discarded whole when the port takes that first word in or before the last
cycle in which the abort is in effect. Its words taken after the abort ends
are discarded too, so no response reaches the port without its first words.
Each discarded response uses its sequence number (Egress payloads), so the
receiver sees a gap. A response whose first word the port takes after the
abort ends leaves whole, after the held word and the closing words of the
cut response, and its first word is offered in the second cycle after the
last cycle in which the abort is in effect or later. A response that reaches
the framer in the last cycle of the abort can therefore still leave whole.

Setting ``ABORT`` again while a held word or closing words are still waiting
changes nothing for them, and the new abort can cut only a response that
starts after them.

``rst_n`` clears the held word and the closing words with the rest of the
response path. The receiver can then see a response with fewer words than
its header gives and no TLAST, as described in Resets of the flight top, and
must drop it. On the ground top the receiver resynchronizes by hunting for
the next header.

TAP
~~~

The TAP is an IEEE 1149.1 controller on ``tck`` with the asynchronous reset
``trst_n``. Its instruction register is 4 bits long and captures 0b0001.
``tdi`` and ``tms`` are sampled on the rising edge of ``tck``, and ``tdo``
changes on the falling edge. Each data register shifts bit 0 first. There is
no boundary-scan register.

====== ============== ======== ============================================
Code   Instruction    DR bits  Capture-DR loads
====== ============== ======== ============================================
0x1    IDCODE         32       ``CFG.idcode``
0x8    REG_ACCESS     46       The oldest unreported result, see below
0xF    BYPASS         1        Zero
other  BYPASS         1        Zero
====== ============== ======== ============================================

IDCODE is selected after ``trst_n`` and after Test-Logic-Reset.

The REG_ACCESS data register is 46 bits long. What you shift in is a request:

====== ============ ==============================================
Bits   Field        Meaning
====== ============ ==============================================
31:0   data         Write data
43:32  address      Byte address, bits 1:0 ignored
44     write        One for a write, zero for a read
45     request      One to issue the request at Update-DR
====== ============ ==============================================

What Capture-DR loads is a result:

====== ============ ==============================================
Bits   Field        Meaning
====== ============ ==============================================
31:0   data         Read data of the result, zero for a write or with ``done`` zero
32     done         A result is reported in this capture
33     error        The access was answered with an error
34     lost         A request was lost since the last capture, see below
45:35  zero
====== ============ ==============================================

At Update-DR with ``request`` set, the TAP pushes the request into a
four-entry asynchronous FIFO to the ``clk`` domain. The ``clk`` side issues the
requests to ``cpn_regs`` one at a time, in order, and returns each result
through a second four-entry FIFO to ``tck``. Each Capture-DR of REG_ACCESS
takes the oldest result not yet reported and sets ``done``. When none has
arrived, ``done`` is zero and the result stays queued for a later capture.
Results therefore come back in request order, and the host matches them by
counting. With ``tck`` at 40 MHz or less, a result is ready for a capture
that follows its Update-DR after at least two cycles in Run-Test/Idle.

A request at Update-DR that finds the request FIFO full, or in reset, is
dropped and never carried out. ``lost`` is then set in the next capture. A
host that keeps at most four requests outstanding never meets a full FIFO.

Resets of the TAP
~~~~~~~~~~~~~~~~~

``trst_n`` resets the TAP controller to Test-Logic-Reset, selects IDCODE, and
resets the ``tck`` side of both FIFOs. ``rst_n`` resets the ``clk`` side. A
reset of either side reaches the other side of both FIFOs through a handshake
on that side's clock (Clocks and resets). The other side closes within three
cycles of its clock after the reset is asserted, clears its pointers and
stays closed until the reset side has been released and has completed the
handshake. Neither side resumes before both are clear, so a request is
carried across whole or not at all.

* ``trst_n`` alone: requests still in the request FIFO are discarded and not
  carried out, except a request that the ``clk`` side issues in the first
  three ``clk`` cycles after ``trst_n`` is asserted, which is carried out
  whole. A request already issued to ``cpn_regs`` is carried out, but its
  result is discarded, as are results waiting in the result FIFO. ``lost`` is
  cleared.
* ``rst_n`` alone: every register is reset, queued requests and results are
  discarded, and the next REG_ACCESS capture shows ``lost``. A REG_ACCESS
  capture in the first three ``tck`` cycles after ``rst_n`` is asserted can
  still take a waiting result, whole, and the capture after it shows
  ``lost``. The TAP state and instruction do not change, and ``tdo`` keeps
  shifting.
* Test-Logic-Reset reached through ``tms`` resets the TAP state and
  instruction but not the FIFOs, so queued requests and results are kept.

Mailbox
~~~~~~~

The incoming mailbox holds one packet of up to 256 port words, exactly as they
would arrive at the test port (header, body, RS parity and CRC). You push the
words in order into ``MBX_IN_DATA`` and then write ``OFFER``. The mailbox then
offers the packet to the framer, which takes it whole at a packet boundary. The
framer treats the mailbox like the port. The end of the offered words plays
the part of TLAST, so a packet whose framing does not end on its last offered
word is dropped with the cause FRAMING, and a header whose length cannot fit
256 port words is dropped with the cause LENGTH. The mailbox never looks into
the words.

``BUSY`` is set from ``OFFER`` until the framer has taken the last word, and
then ``LEVEL`` returns to zero. The following accesses change nothing and are
answered with an error:

* a push while ``BUSY`` is set,
* a push to a packet that already holds 256 words, which also sets
  ``OVERRUN``,
* ``OFFER`` while ``BUSY`` is set or with ``LEVEL`` zero,
* ``CLEAR`` while ``BUSY`` is set.

``OFFER`` while ``OVERRUN`` is set discards the packet instead of offering it,
clears ``LEVEL`` and ``OVERRUN``, and is answered with an error, so a packet
longer than 256 words never reaches the framer and uses no sequence number.
``CLEAR`` discards the packet being filled and clears ``OVERRUN``. ``OFFER``
and ``CLEAR`` in one write act as ``CLEAR``.

The outgoing mailbox holds up to 256 words of responses. A response to the
mailbox is stored whole, and it is visible in ``LEVEL`` and ``PACKETS`` only
once its last word is stored. A response that does not fit in the free space
is dropped whole and sets ``OVERFLOW``, and the responses already stored are
kept. The mailbox never stalls the response path. Reading ``MBX_OUT_DATA``
returns the next stored word, in arrival order, and a read with ``LEVEL`` zero
returns zero with an error. You find the end of each response from its
header.

Voted registers
---------------

Every node configuration and every repair register is held in three copies.
Each copy reloads from the majority of the three on every clock unless the
register is written, and a write loads all three in one cycle. An upset of one
copy is therefore corrected on the next rising edge of ``clk``, and the voted
value, which drives the node logic and the macro steering, does not change.

A testbench injects an upset by forcing one copy for part of a cycle, or by
depositing a value into it, at the hierarchical paths below (from
``cpn_top_ground``). Each copy is a packed value of the type given.

================================================================ ===================== ==============================
Path of the copies (``copy_a``, ``copy_b``, ``copy_c``)          Type                  Contents
================================================================ ===================== ==============================
``u_core.u_scan_net.g_node[k].u_node.u_cfg``                     ``cpn_node_cfg_t``    Configuration of node k
``u_core.u_scan_net.u_root.u_geometry``                          48 bits, below        Pattern geometry in force
``u_core.u_scan_net.u_root.u_table``                             9N + 1 bits, below    Active flags, capture windows
                                                                                       and instructions of every node
``u_core.g_wrap[m].u_wrap.u_word_reg``                           ``cpn_repair_word_t`` Repair word of macro m
``u_core.g_wrap[m].u_wrap.u_modified_reg``                       1 bit                 Modified flag of macro m
``u_core.g_wrap[m].u_wrap.u_state_reg``                          8 bits                Spare pending and aged bits
================================================================ ===================== ==============================

The two registers of the root hold what the root must know of the
configuration ahead of the chain. ``u_geometry`` is written when the
end-of-configuration marker leaves the root, and ``u_table`` at the edge where
the root takes the last word of a CONFIG. N is ``num_nodes``, and node k's
fields are at the bits given.

============== ================== ==================================================
Register       Bits               Field
============== ================== ==================================================
``u_geometry`` 47                 Some node of the pattern runs a test instruction,
                                  so G grows by N - 1 (Core wrappers)
``u_geometry`` 46:34              F (``frame_bits``, at least B)
``u_geometry`` 33:21              F - B
``u_geometry`` 20:5               P - 1 (``frames_minus1``)
``u_geometry`` 4:0                G, the gap after a capture marker
``u_table``    5N + 4k + 4 to      Instruction of node k
               5N + 4k + 1
``u_table``    5N                 Some node is active (``net_any_active``)
``u_table``    4N + k             Node k is active
``u_table``    4k + 3 to 4k       C_k - 1 of node k (``capture_minus1``)
============== ================== ==================================================

An upset of one copy of either root register changes neither the gap after
any capture marker nor whether a STREAM is refused for want of an active host.

The update stage of a core wrapper's WIR (Core wrapper) is voted in the same
way. Its copies are at ``u_wir.u_update`` below the wrapper instance, each a
4-bit opcode, reset to WS_BYPASS by ``wrstn``.

The ``disagree`` output of each register is high while its copies differ, and
it must be low again one cycle after an upset.

RAMs
----

Every RAM of the block is placed behind one of two wrappers, ``cpn_ram_1r1w``
with one read and one write port and ``cpn_ram_1p`` with one port. An array of
up to 4,096 bits is built from flops. A larger one is tiled from the ASAP7
macros that layout places: ``fakeregfile_128x64`` (128 rows of 64 bits, one
read and one write port, a write mask per bit) for 1R1W and ``fakeram_256x64``
(256 words of 64 bits, one port, no write mask) for one port.

.. list-table::
   :header-rows: 1

   * - RAM
     - Words x bits
     - Kind
     - Tiling
     - Macros
   * - Packet buffer
     - 2,048 x 32
     - 1R1W
     - Two words a row by write mask, 8 deep
     - 8 ``fakeregfile_128x64``
   * - RS delay buffer of the framer
     - 256 x 32
     - 1R1W
     - Two words a row by write mask
     - 1 ``fakeregfile_128x64``
   * - RS delay buffer of the loader
     - 256 x 32
     - 1R1W
     - Two words a row by write mask
     - 1 ``fakeregfile_128x64``
   * - Mailbox, ingress
     - 256 x 32
     - 1R1W
     - Two words a row by write mask
     - 1 ``fakeregfile_128x64``
   * - Mailbox, egress (word and last flag)
     - 256 x 33
     - 1R1W
     - One word a row, 2 deep
     - 2 ``fakeregfile_128x64``
   * - OTP image
     - M x 64
     - 1P
     - One word a macro word, ceil(M / 256) deep, flops up to M = 64
     - 2 ``fakeram_256x64`` at M = 512

M is ``num_macros``. The wrappers choose the tiling from their ``WIDTH`` and
``DEPTH`` parameters. A register-file row holds the largest power of two of
words that fits in 64 bits, and each word is written through the mask of its
own slot, so a word that cannot share a row (the 33-bit egress word) takes a
row alone. Words wider than 64 bits take macros side by side, and the depth
takes as many macros as it needs. The one-port macro has no write mask, so
every word takes whole macro words and no write needs a read-modify-write.

Read timing
~~~~~~~~~~~

Every wrapper gives read data after the first rising edge of ``clk`` that
samples the read, one cycle, whether it is built from flops or from macros.
Read data holds until the next read.

* In ``cpn_ram_1r1w``, a read of the word written in the same cycle returns the
  old contents. So does a read of the other word of the same macro row.
* In ``cpn_ram_1p``, a write leaves the read data unchanged.

Read data is taken from the macro outputs through an AND-OR select whose
one-hot select is registered with the read, so no decode sits after the macro.
At the slow corner, read data of the packet buffer is valid about 400 ps after
the clock edge (218 ps clock-to-output of the macro and three gates), and
within 700 ps of it by the layout estimate of synthesis, which counts the
fanout of the select. The logic that takes read data has the rest of the cycle.
In front of the macros, the address, enable and mask decode reaches the macro
pins within 500 ps of the wrapper inputs.

The wrappers have no reset. Their registers hold the read select and, in
``cpn_ram_1p``, the read word and a read flag, which are loaded from the
inputs. Read data is undefined until the first read. Because the output of
``fakeram_256x64`` is taken as unknown after a write, ``cpn_ram_1p`` returns
the macro output only in the cycle after the read and a held copy afterwards.

Simulation models
~~~~~~~~~~~~~~~~~

Synthesis takes the macros from their Liberty files, so the design's file
lists (``rtl/*.f``) do not name them. Every simulation, lint or elaboration
build of a design that holds a wrapper of more than 4,096 bits must add the
models in ``dv/macros`` (file list ``dv/macros/macros.f``). They use the pin
names of the Liberty files.

.. list-table::
   :header-rows: 1

   * - Behaviour
     - ``fakeregfile_128x64``
     - ``fakeram_256x64``
   * - Read
     - ``ren_in`` high at the rising edge of ``rclk``, ``rdata_out`` changes
       after that edge
     - ``ce_in`` high and ``we_in`` low at the rising edge of ``clk``,
       ``rd_out`` changes after that edge
   * - Write
     - ``wen_in`` high at the rising edge of ``wclk``, bits whose
       ``wmask_in`` bit is one
     - ``ce_in`` and ``we_in`` high at the rising edge of ``clk``, whole word
   * - Output without a read
     - Holds
     - Holds, but unknown after a write
   * - Read and write of one row at one edge
     - Read returns the old contents
     - Not possible
   * - Contents after power-up
     - Unknown
     - Unknown
   * - Unknown enable or address
     - Output unknown, and on a write every row unknown
     - Output unknown, and on a write every word unknown

A word never written reads as X in a four-state simulator. In Verilator it
reads as whatever ``--x-initial`` and ``--x-assign`` give, and the RAM unit
test (``make test-ram``) builds with both set to ``unique`` so that a wrapper
which used undefined macro output would fail.

Note that the Liberty files give pins and timing only. The active-high
enables, the mask polarity and the old-contents rule for a read and a write of
one row are assumptions of the models, and must be checked against the
memories that take the place of these macros in a real process.
