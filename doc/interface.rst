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

.. contents::
   :local:
   :depth: 2

Configuration
-------------

Every size comes from one configuration struct, ``cpn_cfg_t`` in ``cpn_pkg``,
passed to either top as the parameter ``CFG``.

============== ======================================= =====================
Field          Meaning                                 Range
============== ======================================= =====================
``build``      ``BUILD_GROUND`` or ``BUILD_FLIGHT``
``num_nodes``  Cores on the scan network, one node each 1 to 64
``bus_width``  Scan network bus width B in bits       8, 16 or 32
``channels``   Scan channels per core                  1 to 32
``log_depth``  Failure-log entries per host and pattern 1 to 16
``num_macros`` SRAM macros                             1 to 512
``geom``       Table of four macro geometries          see below
``macro_type`` Geometry index of each macro            0 to 3
``idcode``     TAP IDCODE value                        bit 0 set
============== ======================================= =====================

A macro geometry (``cpn_geom_t``) has a depth of 64 to 16,384 words (a power
of two), a width of 8 to 144 bits, a column mux of 4, 8 or 16, 1 to 4 spare
columns, 0 to 2 spare rows and a mirror flag. Macros are grouped 32 to an MBIST
engine, so there are ``ceil(num_macros / 32)`` engines. ``CPN_CFG_DEFAULT``
has four nodes, B = 32, eight channels, a log depth of 8 and four macros of
four geometries.

Clocks and resets
-----------------

``clk`` runs the whole core at 320 MHz. ``tck`` runs the TAP at up to 40 MHz,
asynchronous to ``clk``. APB4 and AXI4-Stream are in the ``clk`` domain.

``rst_n`` is asserted asynchronously and released synchronously to ``clk``
inside the block. It resets every ``clk`` register, the repair registers and
the node configurations included. While ``rst_n`` is low and for two cycles
after its release, the ingress port's ready is low, the egress port's valid is
low, and every interrupt and ``repair_ready`` are low. After reset, every
repair word is zero, every node is inactive, and every sequence number is zero.

``trst_n`` resets the TAP controller, its instruction and the TCK side of the
two register FIFOs. A reset of either domain alone clears both sides of both
FIFOs before either side resumes, so a register request crossing at that time
is either carried out whole or not at all. A TAP reset never disturbs packet
traffic, scan or repair. Test-Logic-Reset reached through TMS resets the TAP
state and instruction but not the FIFOs.

Ports
-----

``cpn_top_ground``
~~~~~~~~~~~~~~~~~~

============================ ====== =============== =====================================
Port                         Dir    Width           Meaning
============================ ====== =============== =====================================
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
``func_req[m]``              in     ``cpn_mem_req_t`` Functional request to macro m
``func_rdata[m]``            out    144             Functional read data of macro m
``bist_active[m]``           out    1               Macro m is under BIST, functional requests ignored
``raw_req[m]``               out    ``cpn_raw_req_t`` Request to raw macro m
``raw_rdata[m]``             in     148             Read data of raw macro m
``ecc_event[m]``             in     ``cpn_ecc_event_t`` SECDED correctable error of macro m
``repair_word[m]``           out    64              Voted repair word of macro m
``repair_ready``             out    1               Boot load has ended
``irq_unrepairable``         out    1               Interrupt, level
``irq_uncorrectable``        out    1               Interrupt, level
``irq_scrub_mismatch``       out    1               Interrupt, level
============================ ====== =============== =====================================

Bits of a macro port above the macro's own width or address range are driven
to zero on outputs and ignored on inputs.

``cpn_top_flight``
~~~~~~~~~~~~~~~~~~

The flight top has the same ``clk``, ``rst_n``, OTP, scan, macro, interrupt
and ``repair_ready`` ports. The test port and TAP are replaced as follows.

============================ ====== ====== =====================================
Port                         Dir    Width  Meaning
============================ ====== ====== =====================================
``s_axis_tdata``             in     32     Ingress word
``s_axis_tkeep``             in     4      Must be all ones
``s_axis_tlast``             in     1      Last word of a packet
``s_axis_tvalid``            in     1
``s_axis_tready``            out    1
``m_axis_tdata``             out    32     Egress word
``m_axis_tkeep``             out    4      Always all ones
``m_axis_tlast``             out    1      Last word of a response packet
``m_axis_tvalid``            out    1
``m_axis_tready``            in     1
``psel``                     in     1      APB4 select
``penable``                  in     1
``pwrite``                   in     1
``paddr``                    in     12     Byte address, bits 1:0 ignored
``pwdata``                   in     32
``pstrb``                    in     4      Partial writes are ignored and answered with ``pslverr``
``pprot``                    in     3      Ignored
``pready``                   out    1
``prdata``                   out    32
``pslverr``                  out    1
============================ ====== ====== =====================================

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
``rs`` set and must be zero otherwise.

======= ================ ======== ==============================
Code    Type             Dir      Payload
======= ================ ======== ==============================
0x1     STREAM           ingress  Scan bit stream
0x2     CONFIG           ingress  Network configuration
0x3     REPAIR           ingress  Repair words
0x4     MBIST            ingress  MBIST command and program
0x5     CONTROL          ingress  Status request, sticky-fail clear
0x8     ACK              egress   Applied packet
0x9     ERROR            egress   Dropped or refused packet
0xA     STATUS           egress   Status
0xB     FAIL_LOG         egress   Scan failure log of one pattern
0xC     MBIST_RESULT     egress   MBIST outcome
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
with respect to each other is free.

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
* A CONFIG that arrives while a pattern is partly sent is refused.
* A STREAM that arrives while no host is active is refused.
* STREAM and CONFIG from the source that does not own the network (register
  ``NET_OWNER``) are refused.

While a packet waits, every packet behind it waits too. A refused packet is
answered with ERROR and the cause REFUSED. It is not a request to go back, and
the packets behind it are applied as usual. An MBIST run or a repair write
proceeds while later scan packets flow, so the responses of the two kinds can
leave in either order.

ACK
~~~

A packet with ``ack_req`` set is answered with ACK once it is applied: a
STREAM once its last word has entered the network, a CONFIG once its records
have entered the network, a REPAIR once every write has been granted on the
repair bus, an MBIST once its run has started, and a CONTROL once its status
has been read or its clear carried out. A REPAIR packet with a skipped entry
is answered with ACK even when ``ack_req`` is clear.

Ingress payloads
----------------

STREAM
~~~~~~

The payload is a piece of the scan bit stream, described in Scan network. The
stream continues across STREAM packets, so a pattern can start in one packet
and end in another. A STREAM payload of zero words is applied and does
nothing.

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
4+3j     31:0    capture_ce_mask  Channels clocked during capture
======== ======= ================ =========================================

Unlisted bits are zero. A CONFIG of two words changes only F and P. The new
configuration takes effect between the same two patterns at every node.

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
fail. With both set, the status is taken before the clear. The payload is one
word.

Egress payloads
---------------

Responses use the same header, CRC-32 and RS framing as ingress packets. Each
destination (port, mailbox) has its own response sequence number, zero after
reset and advanced by every response packet sent there. In the ground build,
response RS and its t come from register ``CTRL``. In the flight build,
responses are always RS-coded with the t in ``CTRL``.

ACK, ERROR and STATUS go to the source of their packet. FAIL_LOG and
MBIST_RESULT go to the destination in register ``CTRL``. Responses are merged
at packet granularity. ACK, STATUS and ERROR REFUSED keep the order in which
their packets were accepted. An ERROR for a dropped packet is sent at the
verdict, so it can leave ahead of the ACK of an earlier packet that is still
waiting. FAIL_LOG packets leave in pattern order, and MBIST_RESULT packets
leave in the order the runs ended. The order between these classes is free.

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
0     31:16   Expected sequence number of its source
1     3:0     Cause
1     7:4     Type of the packet (zero for HEADER)
1     8       Source (0 port, 1 mailbox)
1     31:16   HEADER: words discarded while hunting, saturating
===== ======= =================================================

====== ========= ===============================================
Code   Cause     Meaning
====== ========= ===============================================
0x1    HEADER    A header check failed; sent when a later header passes
0x2    LENGTH    Length over the source's limit, or REPAIR not a multiple of three
0x3    TYPE      Not an ingress type
0x4    SEQ       Clean packet with the wrong sequence number
0x5    CRC       CRC-32 mismatch
0x6    RS        Uncorrectable codeword
0x7    RS_OFF    RS clear in the flight build
0x8    FRAMING   TLAST or TKEEP wrong (flight)
0x9    REFUSED   Accepted but refused, see After the verdict
0xA    ABORTED   Unfinished port packet dropped by ``PORT_CTRL``
====== ========= ===============================================

When a packet has more than one fault, the cause is the first in this order:
HEADER, LENGTH, TYPE, RS_OFF, FRAMING, RS, CRC, SEQ.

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

FAIL_LOG and MBIST_RESULT
~~~~~~~~~~~~~~~~~~~~~~~~~

Specified in Scan network and in MBIST and redundancy analysis.

Errors
------

================================================== ==========================================
Case                                               Outcome
================================================== ==========================================
Header check fails                                 Ground: hunt word by word for the next good header. Flight: discard to TLAST. Counted in ``ERR_HEADER``. ERROR HEADER once a header passes
Length, type, RS off, framing                      Packet dropped, ERROR
Uncorrectable codeword or CRC failure              Packet dropped, ERROR, ``irq_uncorrectable``
Wrong sequence number                              Packet dropped, ERROR SEQ with the expected number
CONFIG mid-pattern, STREAM with no active host,     Refused after the verdict, ERROR REFUSED
STREAM or CONFIG from a source not owning the net
MBIST with its engines busy, MBIST or REPAIR       Waits
during the boot load
REPAIR entry for a macro that does not exist       Entry skipped, counted in the ACK
Failure log full                                   Entries counted, not logged
================================================== ==========================================

A dropped or refused packet changes no configuration, repair register or
chain.

Throughput
----------

The ingress port takes one word per cycle with packets back to back, and the
framer, packet buffer and dispatcher add no idle cycle between packets. The
packet buffer holds 2,048 payload words. When it is full, ``tp_in_ready``
(``s_axis_tready``) is held low and nothing is dropped.

Scan network
------------

To be completed ahead of the network RTL.

Memory wrapper and repair
-------------------------

To be completed ahead of the wrapper RTL.

MBIST and redundancy analysis
-----------------------------

To be completed ahead of the MBIST RTL.

Repair loader and scrub
-----------------------

To be completed ahead of the loader RTL.

Registers, TAP and mailbox
--------------------------

To be completed ahead of the register RTL.
