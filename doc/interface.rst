Berehynia-LL interface specification
====================================

Berehynia-LL carries AXI4 between two packages over eight SerDes lanes. You
connect a local AXI manager to the subordinate port ``s_axi``, your local
memory or DMA targets to the manager port ``m_axi``, the eight lanes of a PHY
to the ``phy_`` ports and a processor to the APB port. Requests presented on
``s_axi`` of one instance appear on ``m_axi`` of the other instance, and their
responses travel back. Both directions of the link carry all five AXI
channels.

Everything runs on one clock ``clk`` (320 MHz, 3.125 ns), which is the PHY's
parallel clock, with one synchronous active-low reset ``rst_n``.

Top level
---------

Parameters
~~~~~~~~~~

The data, address and ID widths are fixed. The parameters below exist so that
the formal harness can build the link layer at small sizes. Both instances of
a link must use the same values.

The replay and reorder depths default to 256 flits, twice what one round trip
needs. With 128 flits for both, two losses within a round trip run the sender
out of replay entries, and over seeds 1 to 30 ``replay_storm`` reached 95.28%
(seed 14) to 99.48% of the error-free figure, below its 97% target at 12
seeds. At 256 the send window, min(2 x ``ReplayDepth``, 2^(SeqW-2)), is 256
and equals the reorder depth. Lower depths remain legal. The figures are in
the README.

==================  =======  =============================================================
Parameter           Default  Meaning
==================  =======  =============================================================
``SeqW``            10       Sequence number width (4 to 10). Unused header bits are zero.
``ReplayDepth``     256      Replay buffer entries (flits)
``ReorderDepth``    256      Reorder buffer entries (flits)
``RBufBeats``       512      R receive buffer and R credit pool (beats)
``WBufBeats``       512      W receive buffer and W credit pool (beats)
``QueueDepth``      64       AW, AR and B receive queues and their credit pools
``MaxOutstanding``  64       Outstanding reads and outstanding writes on ``s_axi``
==================  =======  =============================================================

Ports
~~~~~

The AXI ports carry every AXI4 signal except the user signals. ``s_axi`` is
a subordinate and ``m_axi`` a manager, with the same signal set.

=========================  ======  =====  ======================================================
Port                       Dir     Width  Description
=========================  ======  =====  ======================================================
``clk``                    in      1      Clock, 320 MHz
``rst_n``                  in      1      Synchronous reset, active low
``s_axi_aw{valid,ready}``  in/out  1      Write address handshake
``s_axi_awid``             in      8      Write ID
``s_axi_awaddr``           in      48     Write address
``s_axi_awlen``            in      8      Beats minus one
``s_axi_awsize``           in      3      Bytes per beat, log2
``s_axi_awburst``          in      2      FIXED, INCR, WRAP
``s_axi_aw{lock,cache}``   in      1, 4   Passed through
``s_axi_aw{prot,qos}``     in      3, 4   Passed through
``s_axi_awregion``         in      4      Passed through
``s_axi_w{valid,ready}``   in/out  1      Write data handshake
``s_axi_wdata``            in      1024   Write data
``s_axi_wstrb``            in      128    Byte strobes
``s_axi_wlast``            in      1      Last beat
``s_axi_b{valid,ready}``   out/in  1      Write response handshake
``s_axi_bid``              out     8      Response ID
``s_axi_bresp``            out     2      Response
``s_axi_ar*``              in      as AW  Read address, same fields as AW
``s_axi_r{valid,ready}``   out/in  1      Read data handshake
``s_axi_rid``              out     8      Read ID
``s_axi_rdata``            out     1024   Read data
``s_axi_rresp``            out     2      Read response
``s_axi_rlast``            out     1      Last beat
``m_axi_*``                --      --     Manager, same names and widths, directions reversed
``apb_paddr``              in      12     Register address
``apb_psel``               in      1      Select
``apb_penable``            in      1      Access phase
``apb_pwrite``             in      1      Write
``apb_pwdata``             in      32     Write data
``apb_pstrb``              in      4      Write byte strobes
``apb_pprot``              in      3      Ignored
``apb_prdata``             out     32     Read data
``apb_pready``             out     1      Ready
``apb_pslverr``            out     1      Error
``phy_train_req``          out     1      Request PHY training
``phy_train_done``         in      1      PHY trained and deskewed
``phy_tx_data``            out     1024   Eight 128-bit lane words, lane l in bits 128l+127:128l
``phy_tx_valid``           out     1      Lane words valid
``phy_tx_sos``             out     1      Start of stream, marks the first half of a flit
``phy_rx_data``            in      1024   Eight deskewed 128-bit lane words
``phy_rx_valid``           in      1      Lane words valid
``phy_rx_sos``             in      1      Start of stream seen by the far transmitter
=========================  ======  =====  ======================================================

Reset
~~~~~

``rst_n`` is sampled on the rising edge of ``clk``. While it is low, no port
accepts or presents a transfer: every READY and VALID output of ``s_axi`` and
``m_axi`` is low, ``apb_pready`` is low, ``phy_tx_valid`` and
``phy_train_req`` are low. Every register returns to its reset value, and the
link layer returns to the FRESH state with its sequence numbers, credit
counters, buffers and outstanding tables empty. In the first cycle after
``rst_n`` rises, every port can accept a transfer again. A reset of one
instance is seen by the other as a peer reset (see `Link-state handshake`_).

The control fields that go with a VALID are reset as well, so they are known
from the first cycle after reset even in a netlist that starts unknown. These
are BID, BRESP, RID, RRESP and RLAST of ``s_axi``, and every field of the AW
and AR channels of ``m_axi`` together with WSTRB and WLAST. They read 0 after
reset and keep their last value while their VALID is low. Data (RDATA, WDATA)
is not reset.

Flit format
-----------

A flit is 256 bytes. It is sent as two 128-byte halves on consecutive cycles.
Byte numbers below are flit byte indices, from 0 to 255.

==========  ====================================================
Bytes       Content
==========  ====================================================
0 to 5      Header, 48 bits, byte k holds header bits 8k+7 to 8k
6 to 245    Slots 0 to 14, 16 bytes each, slot s at byte 6+16s
246 to 249  CRC-32, least significant byte first
250 to 255  Reed-Solomon parity
==========  ====================================================

Within a slot, byte j holds slot bits 8j+7 to 8j. The first wire half carries
bytes 0 to 127 and the second bytes 128 to 255, so slot 7 (bytes 118 to 133)
straddles the two halves.

Header
~~~~~~

==========  =====  ===========================================================================
Field       Bits   Meaning
==========  =====  ===========================================================================
flit_type   0      0: NULL (unsequenced, header only). 1: DATA (sequenced).
link_state  2:1    Sender's handshake state. 0: FRESH, 1: SYNC, 2: RUN, 3: reserved.
seq         12:3   DATA: sequence number. NULL: the sender's next sequence number in RUN,
                   free in FRESH and SYNC.
ack         22:13  See below.
nak_valid   23     A missing flit is reported.
nak_mode    24     0: SINGLE, 1: RANGE.
nak_seq     34:25  Lowest missing sequence number.
credit_ch   37:35  Channel of credit_cnt. 0: R, 1: W, 2: AW, 3: AR, 4: B. 5 to 7 are reserved.
credit_cnt  47:38  Cumulative count of freed receive entries of credit_ch, modulo 1,024.
==========  =====  ===========================================================================

The ``ack`` field depends on ``nak_valid`` and ``nak_mode``:

* Without a NAK, ``ack`` is the last sequence number received in order.
* With a SINGLE NAK, only ``nak_seq`` is missing, and ``ack`` is the end of the
  run received from ``nak_seq+1``. It equals ``nak_seq`` when ``nak_seq+1``
  has not arrived.
* With a RANGE NAK, every sequence number from ``nak_seq`` to ``ack`` is
  missing.

In all three cases every sequence number before ``nak_seq`` (or up to and
including ``ack`` without a NAK) has been received. Ack, NAK and credit fields
are state, not events. Every header, NULL or DATA, first transmission or
resend, carries the values current when it is built, so a lost header loses
nothing that the next one does not repeat. A NULL flit carries a payload of
fifteen zero slots.

``credit_ch`` advances R, W, AW, AR, B, R, and so on, once per transmitted
flit of either type. A received header with ``link_state`` 3 or ``credit_ch``
above 4 is dropped whole and counted as a protocol error. The link stays up.

CRC
~~~

The CRC is the CRC-32 of IEEE 802.3 (polynomial 0x04C11DB7, reflected, initial
value and final XOR 0xFFFFFFFF) over bytes 0 to 245. It equals Python's
``zlib.crc32(flit[0:246])`` and is stored at bytes 246 to 249 with its least
significant byte first.

Reed-Solomon FEC
~~~~~~~~~~~~~~~~

The flit holds three byte-interleaved codewords. Codeword c (0, 1 or 2)
contains every byte whose index is c modulo 3, in index order, so codeword 0
has 86 bytes and codewords 1 and 2 have 85. The last two bytes of each
codeword are its parity:

========  ======  ===========  ============
Codeword  Length  Data bytes   Parity bytes
========  ======  ===========  ============
0         86      0, 3 .. 249  252, 255
1         85      1, 4 .. 247  250, 253
2         85      2, 5 .. 248  251, 254
========  ======  ===========  ============

Each codeword is a shortened systematic Reed-Solomon code over GF(2^8) with
primitive polynomial 0x11D, generator roots alpha^0 and alpha^1 (alpha = 2,
first consecutive root 0). The first byte of a codeword is its highest-degree
coefficient. ``reedsolo.RSCodec(2, fcr=0, prim=0x11d, generator=2)`` encodes a
codeword's data bytes into the same parity, and ``galois.ReedSolomon(255, 253,
field=galois.GF(2**8, irreducible_poly=0x11d), alpha=2, c=0)`` in its shortened
form does the same.

The receiver computes S0 = r(alpha^0) and S1 = r(alpha^1) for each codeword. S0
is the error value, and log(S1) - log(S0) modulo 255 is the error position
counted from the last byte of the codeword (0 is the last parity byte). The
receiver corrects the byte when both syndromes are nonzero and the position
lies inside the codeword. A codeword with exactly one syndrome zero, or with a
position outside it, is uncorrectable. The CRC is checked after correction.
A flit is good when every codeword is clean or corrected and the CRC matches,
and bad otherwise. A bad flit is dropped whole and its header is not used.

Lane striping
~~~~~~~~~~~~~

Flit byte i is sent on lane i modulo 8. Within one cycle the 128 bytes of a
half fill the eight 16-byte lane words, so half byte b is byte b/8 (bits
8(b/8)+7 to 8(b/8)) of lane b modulo 8. Three consecutive bytes on one lane
are 8 flit bytes apart, so they fall in three different codewords, and a
burst of up to three bytes on one lane is corrected.

``phy_tx_sos`` is asserted with the first half of the first flit after the
transmitter starts and then with the first half of every 64th flit. The
receiver aligns on any half marked with ``phy_rx_sos``.

``phy_rx_valid`` low is a pause in which no word is lost. Halves pair on
valid cycles, so a pause between the two halves of a flit makes that flit bad
and drops the half after the pause, and ``phy_rx_sos`` realigns the receiver.

Messages
--------

The payload slots of DATA flits form one continuous slot stream in sequence
order. A message starts with a header slot, whose bits 2:0 hold the message
tag, and may continue into the next DATA flit. PAD is a single all-zero slot.
It is placed wherever no message can start, for example after the one header
of each tag that a row allows, or at the end of a flit when nothing more is
staged. It never appears inside a message, and the receiver skips each PAD
slot on its own. Tags 6 and 7 are reserved, and a message that starts with
one makes its flit malformed (see `Malformed flits`_).

=======  ===  ================  ===============================
Message  Tag  Slots             Content
=======  ===  ================  ===============================
PAD      0    1                 Nothing
AW       1    1                 Write address request
W        2    1 + sum(8 or 9)   1 to 4 write beats of one burst
AR       3    1                 Read address request
R        4    1 + 8k, k = 1..4  k read beats of one burst
B        5    1                 Write response
=======  ===  ================  ===============================

AW and AR slot
~~~~~~~~~~~~~~

======  ======
Field   Bits
======  ======
tag     2:0
id      10:3
addr    58:11
len     66:59
size    69:67
burst   71:70
lock    72
cache   76:73
prot    79:77
qos     83:80
region  87:84
zero    127:88
======  ======

B slot
~~~~~~

=====  ======
Field  Bits
=====  ======
tag    2:0
id     10:3
resp   12:11
zero   127:13
=====  ======

R message
~~~~~~~~~

The header slot is followed by k beats of eight data slots each. Slot m of a
beat holds data bits 128m+127 to 128m. Every beat of one R message belongs to
the same burst (one ID), and only the last beat of a message can carry RLAST.

=====  ==========================================
Field  Bits
=====  ==========================================
tag    2:0
id     10:3
beats  12:11, k minus one
resp   20:13, beat j in bits 14+2j to 13+2j
last   21, the final beat of the message is RLAST
zero   127:22
=====  ==========================================

W message
~~~~~~~~~

The header slot is followed by k beats. A beat whose full flag is set is
eight data slots, and its strobes are all ones. Any other beat is a strobe
slot (``wstrb`` in bits 127:0) followed by its eight data slots. Every beat of
one W message belongs to the same burst, and only the last beat of a message
can carry WLAST.

=====  ===========================================
Field  Bits
=====  ===========================================
tag    2:0
beats  4:3, k minus one
full   8:5, beat j in bit 5+j has every strobe set
last   9, the final beat of the message is WLAST
zero   127:10
=====  ===========================================

Packing rules
~~~~~~~~~~~~~

* A message carries the run of consecutive staged beats of the burst at the
  head of staging, up to four, as staged when the message starts. The packer
  never waits for more beats.
* At most one header slot of each tag starts in each slot-aligned row (slots 0
  to 7, slots 8 to 14).
* R and B messages go ahead of requests, B ahead of R. After
  ``RESP_WEIGHT`` consecutive response messages while a request waits, one
  request message goes. A request waits when it is staged, has credit, its
  tag is still free in the row and, for W, its AW has been packed. The count
  restarts after a request message and after a response message while no
  request waits. Requests take turns in the order AW, AR, W.
* A W message goes only after the AW message of its burst, and W bursts go in
  AW order.
* A message goes only when the far receive buffer has credit for all of it.
  It is never shortened to fit the credit.
* Header bits of beats beyond the message's beat count are zero.
* The packer packs only while the handshake state is RUN. A flit whose row 0
  holds nothing but PAD is not sent, so an idle link carries NULL flits.

Buffer sizes
~~~~~~~~~~~~

Besides the receive buffers, which are the credit pools, each instance stages
traffic towards the packer. These depths decide when READY falls at a port.

==========================  ========  ====================================
Staging                     Depth     Port effect
==========================  ========  ====================================
W, in ``bry_axi_sub``       64 beats  ``s_axi_wready`` falls when full
AW and AR, ``bry_axi_sub``  4 each    ``s_axi_awready``, ``s_axi_arready``
R, in ``bry_axi_mgr``       64 beats  ``m_axi_rready`` falls when full
B, in ``bry_axi_mgr``       4         ``m_axi_bready`` falls when full
==========================  ========  ====================================

``bry_axi_mgr`` drives WLAST from the AW length, so
a W message whose ``last`` flag disagrees with the AW length is a protocol
violation by the far side. A sender never places two headers of one tag in a
row, and the receiver checks this (see `Malformed flits`_). No receive-buffer
entry leaves, and no credit is returned, in the cycle of a clear.

Receive buffers
~~~~~~~~~~~~~~~

``bry_unpack`` takes a whole flit from ``bry_reorder`` in any cycle and never
stalls it, because the credits guarantee room in every receive buffer. It finds
the message boundaries of the flit, writes every R or W beat whose last slot is
in the flit to its buffer, and pushes every AW, AR and B slot to its queue. A
flit completes at most two beats, and a row holds at most one header of each
tag, so each buffer and queue takes at most two writes per cycle.

Each buffer and queue is built as two banks of half its depth. Writes
alternate between the two banks by the buffer's own write index, so two
entries written in one cycle always land in different banks. Reads alternate
in the same order, at up to one entry per cycle, and you see the entries of a
buffer in the order of their messages in the slot stream. ``RBufBeats``,
``WBufBeats`` and ``QueueDepth`` must therefore be even.

=======  ==========================  =================================================
Buffer   Banks                       Entry
=======  ==========================  =================================================
R        2 x ``RBufBeats`` / 2       Data, RID, RRESP and RLAST of one beat
W        2 x ``WBufBeats`` / 2       Data, strobes (all ones for a full beat), WLAST
AW, AR   2 x ``QueueDepth`` / 2      Every address-channel field
B        2 x ``QueueDepth`` / 2      BID and BRESP
=======  ==========================  =================================================

A beat or request whose last slot is in a flit released in cycle n reaches the
head of an empty buffer in cycle n+6. Each handshake at a buffer head frees
one entry, which is returned as a credit (see Credits).

Malformed flits
~~~~~~~~~~~~~~~

``bry_unpack`` checks every released flit against the message rules that the
flit shows on its own. A flit is malformed when a message in it starts with a
reserved tag (6 or 7), or when one of its rows holds two AW, two AR or two B
headers. Two R or W headers cannot share a row, because each of these
messages takes at least nine slots. A message that runs past the end of a
flit is legal, because it continues in the next DATA flit.

The receiver writes nothing from a malformed flit to any buffer or queue,
and nothing from the flits after it until the link layer has cleared. It
reports one protocol error, however many rules the flit breaks, which counts
in ``CNT_PROTO_ERR`` and ``ERR_CNT``. The protocol error fails the link at
once, as an exceeded ``RETRAIN_LIMIT`` does: ``CNT_LINK_FAIL`` and ``ERR_CNT``
count the failure, the link layer clears 6 cycles after the malformed flit is
released, and the state machine holds FAILED until you clear
``CTRL.TRAIN_EN`` (see `Link failure and clear`_). No entry of the malformed
flit reaches an AXI port. When you set ``TRAIN_EN`` again, a far instance that
is still in RUN sees a peer reset.

The flit is not unpacked in part, because that would leave the link in a
state the sender cannot know. For example, a dropped second AW would return
one credit too few, and the manager port would pair its W beats with the next
AW.

Credits
-------

Each channel has its own credit pool at the receiver: ``RBufBeats`` R beats,
``WBufBeats`` W beats and ``QueueDepth`` AW, AR and B entries. A W beat and its
strobes use one W credit.

The receiver counts every entry that leaves a receive buffer towards
``bry_axi_sub`` or ``bry_axi_mgr`` in a 10-bit cumulative counter per channel
and reports the counters in turn in ``credit_cnt``. The sender keeps a 10-bit
count of the entries it has consumed per channel. Its available credit is
``pool - ((consumed - returned) mod 1024)``, where ``returned`` is the latest
``credit_cnt`` received for the channel. An R or W message consumes one credit
per beat and any other message consumes one entry, when its header slot is
packed.

Both counters restart at zero when the link layer clears to FRESH. A credit is
returned when its entry leaves the receive buffer, not at the AXI handshake.
A transfer still held at an AXI port across a clear left its buffer before the
clear, so it belongs to the old session and returns no credit in the new one.

Sequencing
----------

The sender numbers DATA flits modulo 2^SeqW and never has more than
min(2 * ReplayDepth, 2^(SeqW-2)) flits outstanding, counted from its oldest
held flit. That is 256 at the default sizes, half of the space that the
receiver treats as "ahead". Because the flit that holds release is itself
still held by the sender, no flit is sent 256 or more ahead of the receiver's
release point, so at the default sizes the receiver never drops a flit for
being too far ahead.

The receiver keeps a release point, the next sequence number it will release.
``ReorderDepth`` must be a power of two from 2 to 2^(SeqW-2). For a DATA flit
with sequence s, let d = (s - release point) modulo 2^SeqW:

* d at or above 2^(SeqW-1) is a duplicate and is dropped, as is a second copy
  of a held flit;
* d below ``ReorderDepth`` is accepted and, unless it passes straight through,
  held at s modulo ``ReorderDepth``;
* any other d is dropped.

Every flit less than ``ReorderDepth`` ahead of the release point can be held,
so a dropped flit becomes the lowest missing one as soon as every flit below it
has arrived. It is then reported in a RANGE NAK at once, while release may
still be working through the flits below it.

Held flits sit in two row banks of ``ReorderDepth`` entries, row 0 in one and
row 1 in the other, with the sequence number in slot position 7 of row 1. A
flit passes straight through only if d is 0, nothing is held and no buffer read
is in flight when its row 0 arrives. It leaves on ``bry_release_if`` in the
cycle after its row 1. Every other accepted flit goes through the buffer, both
rows. While the flit at the release point is held and its row 1 has been
written, both banks are read at its entry, one flit every cycle, and the flit
leaves 2 cycles after its read. The release point moves past a flit when its
read starts or when its row 0 passes straight through, 2 cycles before the flit
leaves.

At most one flit leaves per cycle, with its 15 slots and its sequence number,
and its sequence number is that of the flit before plus one, starting from 0
after a clear. Release from the buffer runs at up to twice the rate at which
the link delivers flits, which lets a backlog behind a filled gap drain while
new flits keep arriving.

The NAK reports the lowest missing sequence number. It is SINGLE when
``nak_seq+1`` has arrived, or when ``nak_seq`` is the last sequence number
known to have been sent. It is RANGE otherwise. The ack and NAK fields
describe what has been received, not what has been released, so held flits do
not hold back the far sender's window. A NULL flit's ``seq`` tells
the receiver the last sequence number sent (``seq-1``), so a lost tail is
reported too. A NULL flit whose ``seq`` lies behind what was received is
ignored. NULL and DATA flits are used for sequencing only under the same
handshake rule, and a header with ``link_state`` 3 or ``credit_ch`` above 4
is forwarded for counting but not used. While ``nak_valid`` is 0,
``nak_mode`` and ``nak_seq`` are zero.

Resend rules
~~~~~~~~~~~~

A NAK frees entries as any header does. Its resend request is dropped while a
resend runs, whether its range lies inside the running one or not, and the
NAK, repeated in later headers, acts after the resend ends. One register holds
the last ``nak_seq`` acted on, with one ``NAK_HOLDOFF`` timer, and a NAK for
the same ``nak_seq`` is not acted on again before the timer runs out. Full
resends have their own holdoff timer. A replay timeout or a retrain starts a
full resend only when that timer has run out. A retrain replaces a running
resend, and the replay timeout does not fire while a resend runs. A resend
skips entries that were freed after it started. Resent flits carry the
current ack, NAK and credit fields with their original sequence number.

The sender also keeps the run of flits that it has resent recently, so that
NAKs which the far side sent before a resend reached it do not start the
resend again. A NAK outside the run that is acted on starts a new, empty run
at its ``nak_seq``. Each flit that is resent next in sequence order joins the
run, whether a NAK or a full resend sends it. The first flit leaves the run
``NAK_HOLDOFF`` cycles after the NAK that started it was acted on, at the next
flit slot, and each later flit one flit slot after the flit before it. No flit
therefore stays in the run longer than ``NAK_HOLDOFF`` after its own resend.
The run is emptied when the far side acknowledges all of it, and it holds at
most one send window of flits. NAKs that meet the run are handled as follows:

* A NAK whose ``nak_seq`` lies in the run is not acted on when it is SINGLE,
  or when it is RANGE and its ``ack`` lies in the run too.
* A RANGE NAK whose ``nak_seq`` lies in the run and whose ``ack`` lies beyond
  it resends only the flits from the end of the run to ``ack``. The run keeps
  its timing and grows with them.
* A NAK in the run, or for the flit just after it, waits for the next header
  when a flit joins the run in that cycle.

The far side repeats a NAK in every header until its gap fills, so a resend
that is lost on the link is NAK'd again and resent once its flit has left the
run, or by the replay timeout. Its next resend can therefore wait as long as
``NAK_HOLDOFF`` after the NAK that started the run, plus one flit slot for each
flit ahead of it in the run. For the run to cover every NAK that is still on
its way, ``NAK_HOLDOFF`` must be at least the ack loop (31 + C, see `Replay
timeout`_). A shorter setting is legal and costs only flits that are resent
twice.

The sender counts a protocol error for an ack or NAK beyond the last sequence
number sent, and for a NAK outside the window or for a sequence it does not
hold. The error fails the link at once, as a malformed flit does (see
`Malformed flits`_).

The transmitted receive state can trail the released flits by up to two
cycles, so a header may still NAK a flit that has just been released. The
sender holds that flit until it is acknowledged, so the cost is at most one
duplicate resend, which the receiver drops.

A received header reaches the replay unit, the packer and the link state
machine at most 4 cycles after its row 0 leaves ``bry_protect``. The
receive state in transmitted headers reflects a flit at most 8 cycles after
its row 1. No flit is released in the cycle after a clear.

Replay timeout
~~~~~~~~~~~~~~

The replay timer counts the cycles of ``LINK_UP`` in which the sender holds
flits and no received header moves its first unacknowledged sequence number
forward. It restarts on that progress and when a full resend starts, and it
stays at zero while nothing is held. When it reaches ``REPLAY_TIMEOUT``, a
full resend starts as soon as the full-resend holdoff allows.

On a clean link the timer runs longest after a pause in traffic. It then
counts from the first flit sent into an empty replay buffer until the header
that acknowledges that flit reaches the replay unit. This ack loop is the
block's own latency, summed over both instances, plus the round trip C of the
channel. C is the sum of the two one-way delays from ``phy_tx_data`` of one
instance to ``phy_rx_data`` of the other, and it is set by your PHY, lanes and
package. The timer never fires on a clean link when::

   REPLAY_TIMEOUT >= 31 + C

The block's own 31 cycles are fixed by the RTL and are the same for every
instance:

==========================================================  ======
Stage                                                       Cycles
==========================================================  ======
Row 0 leaves ``bry_replay`` until it is on ``phy_tx_data``  4
Far instance, ``phy_rx_data`` until its ack is on the pins  17
Far instance, wait for its next flit slot                   0 or 1
``phy_rx_data`` until the header reaches ``bry_replay``     9
Total, at most                                              31
==========================================================  ======

The timer is compared with ``REPLAY_TIMEOUT`` once per flit slot, so the
exact smallest value can lie up to two cycles below 31 + C. In the testbench
each direction of the channel delays by 87 cycles, so C is 174 and 31 + C is
205. There the replay unit sees an ack loop of 204 cycles (``make test
TEST=replay_timeout_clean``). A setting of 203 started full resends and 204
did not.

A smaller value fires after every pause in traffic, because acks that are
still on their way cannot stop the timer. The full resend sends flits that
the far side already has, and the far side drops them as duplicates, so
nothing is lost, duplicated or reordered and the link stays up. The cost is
bandwidth. Under steady traffic the full resend holds back new flits, the
next new flit again goes into an empty replay buffer, and the timeout
repeats. In the testbench at 200 cycles every DATA flit was sent twice, with
one full resend every 408 cycles (``make test TEST=replay_timeout_short``).
At most one full resend starts per ``NAK_HOLDOFF``.

The hardware accepts every value and does not raise one below 31 + C, because
the block cannot know C. A floor at its own 31 cycles would still let every
value up to 30 + C fire. You must compute the value from the round trip of
your channel, and leave a margin above it on a link that loses flits. A lost
flit stops in-order progress from the ack of the flit before it until the ack
of its resend, which is one ack loop plus the time the NAK takes to act. In the
testbench a single lost flit (``lost_flit``) let the timer reach 209 cycles,
against 203 on a clean link, so a value close to 31 + C also starts a full
resend after each loss.

Link-state handshake
--------------------

Each instance keeps a handshake state and sends it in every header. DATA flits
go only in RUN, and the first DATA flit after entering RUN has sequence number
0.

==================  ==============  =============  ============
Local state         Receives FRESH  Receives SYNC  Receives RUN
==================  ==============  =============  ============
FRESH (sends NULL)  to SYNC         to SYNC        flit ignored
SYNC (sends NULL)   stay            to RUN         to RUN
RUN (sends DATA)    peer reset      stay           stay
==================  ==============  =============  ============

Only good flits count. A flit is processed in the state it moves the receiver
to, so a DATA flit is accepted when its header says RUN and the local state
is RUN, or is SYNC and moves to RUN with this flit. Ack, NAK, credit fields
and the NULL flit's next sequence are used only from headers that say RUN
while the local state is RUN.

After a reset of the block, the receive side ignores the PHY for 1,024 cycles,
well over a round trip. Without this quiet time, flits that the peer sent
before the reset could reach the new session. For example, the peer reaches
RUN and sends DATA 0 while this instance is in SYNC, and this instance is
reset and back in SYNC before that flit arrives.

A peer reset seen in RUN clears the link layer (see `Link failure and
clear`_), counts a peer reset and returns the local state to FRESH.

Link state machine
------------------

``bry_lsm`` runs the PHY. ``LINK_UP`` in STATUS is the state UP together with
the handshake state RUN.

========  ================================================================
State     Behavior
========  ================================================================
DISABLED  ``CTRL.TRAIN_EN`` is low. Nothing is transmitted.
TRAIN     ``phy_train_req`` is high until ``phy_train_done`` rises.
          Nothing is transmitted. Times out after ``TRAIN_TIMEOUT``
          cycles.
ALIGN     The transmitter runs. The receiver waits for ``phy_rx_sos``.
          Times out after ``ALIGN_TIMEOUT`` cycles.
UP        Flits flow in both directions.
FAILED    The link has failed. Nothing is transmitted. Held until software
          clears ``CTRL.TRAIN_EN``.
========  ================================================================

A retrain returns to TRAIN and is counted. It starts on ``RETRAIN_THRESH``
consecutive bad flits, on ``SILENCE_TIMEOUT`` cycles in UP without a good
flit, on a training or alignment timeout, and on a fall of
``phy_train_done`` outside TRAIN. A retrain is recovered after
``RECOVER_FLITS`` consecutive good flits in UP. The run starts with the flit
that ends ALIGN. More than ``RETRAIN_LIMIT`` unrecovered retrains in a row
fail the link, and so does a malformed flit (see `Malformed flits`_).

Until the first ``LINK_UP`` after ``TRAIN_EN`` rises, training repeats without
counting towards ``RETRAIN_LIMIT``, so the instance that is enabled first waits
for its partner. These attempts are not retrains, and ``CNT_RETRAIN`` and
``ERR_CNT`` do not count them. During that time the link is treated as closed, and new AXI
requests complete with SLVERR at once, as in DISABLED. A retrain keeps the
link-layer state. Flits that the replay unit sends in the cycles after UP is
left, and a flit cut after its first half, never reach the PHY and are resent
after the retrain. When the link is UP again, the replay unit resends every
flit it holds, from the oldest, unless a full resend started less than
``NAK_HOLDOFF`` before. The far side's NAKs then recover what the retrain
lost.

A clear of ``CTRL.TRAIN_EN`` in TRAIN, ALIGN or UP is treated as a link
failure, so every outstanding transaction completes, and the state machine
then enters DISABLED. It is counted in ``CNT_LINK_FAIL`` only after the first
``LINK_UP``. A clear of ``TRAIN_EN`` in FAILED returns to DISABLED without a
second clear or count. The retrain that exceeds the limit counts once as a
retrain and once as a link failure.

The PHY holds ``phy_train_done`` low while it trains. TRAIN ends on a rising
edge of ``phy_train_done``, so a PHY that is asked to retrain must drop it
first. A good flit is one that passes the FEC and CRC checks, and only good
flits restart the silence timer and the good-flit run. A setting of zero for
``RETRAIN_THRESH``, ``RECOVER_FLITS`` or a timeout acts as one. A new timeout
value takes effect when its timer is next loaded.

A header with ``link_state`` 3 or ``credit_ch`` above 4 is counted once, by
the link state machine, as a protocol error.

Link failure and clear
~~~~~~~~~~~~~~~~~~~~~~

The link layer clears in one cycle on a link failure, on a fall of
``TRAIN_EN`` and on a peer reset seen in RUN. A transfer whose VALID is
already high at an AXI port is not part of the clear and completes unchanged.
A presented AR or AW on ``m_axi`` counts as issued, and failure handling
starts after it. A request on ``s_axi`` belongs to the session in which its
address handshake takes place.

* ``bry_axi_sub`` drops its staging and completes every outstanding read with
  its remaining beats as SLVERR (RLAST on the last) and every outstanding write
  with BRESP SLVERR after accepting and discarding its remaining W beats. Per-ID
  order holds.
* ``bry_axi_mgr`` drops its staging and the requests it has not issued,
  completes an issued write burst with zero-strobe beats, and accepts and
  discards every response still owed by the local subordinate. It issues
  nothing new until every transaction issued before the clear has completed.
* The packer (with any partly packed message), replay, reorder and unpack
  units return to FRESH.

Every R beat that the block completes locally with SLVERR carries zero data.
While the link is DISABLED or FAILED, or before its first ``LINK_UP``, new
requests on ``s_axi`` complete with SLVERR at once: a read with ``len+1``
beats of zero data, a write after its W beats are accepted and discarded.
While the link trains, aligns or runs the handshake after a retrain, requests
wait behind credits.

Ordering
--------

========================================  ===============================================
Requests that meet                        Outcome
========================================  ===============================================
Two reads with the same ID                R beats return in AR order
Two writes with the same ID               B responses return in AW order
A local and a remote completion, same ID  Returned in request order for that ID
Reads with different IDs                  Order is free. R beats of different IDs may
                                          interleave as the far subordinate returns them.
Writes with different IDs                 Issued on the far ``m_axi`` in ``s_axi`` AW
                                          order. B order is free.
A read and a write to one address         Order is free, as between AXI read and write
                                          channels. Software must wait for B before a
                                          read that must see the write.
AR and AW on the far ``m_axi``            Each channel is issued in arrival order. The
                                          order between the channels is free.
W beats on ``s_axi``                      Accepted only after their burst's AW has
                                          been accepted, in AW order
W beats on the far ``m_axi``              In AW order. WVALID never waits for AWREADY.
Register access during a clear            The access completes normally
========================================  ===============================================

Burst legality
--------------

``bry_axi_sub`` completes an illegal burst locally with SLVERR, counts it in
``CNT_ILLEGAL_BURST`` and sends nothing across the link. A read gets ``len+1``
beats of zero data with SLVERR and RLAST on the last, a write gets its W beats
accepted and discarded and then BRESP SLVERR. A burst is illegal when:

* ``burst`` is 3 (reserved);
* ``burst`` is FIXED and ``len`` is above 15;
* ``burst`` is WRAP and ``len`` is not 1, 3, 7 or 15, or ``addr`` is not a
  multiple of the beat size;
* ``burst`` is INCR and the burst crosses a 4 KB boundary, that is
  ``addr[47:12]`` differs from the 4 KB page of its last byte
  ``(addr aligned to size) + (len+1) * 2^size - 1``.

A FIXED burst and a legal WRAP burst never cross a 4 KB boundary. A write
must carry exactly ``len+1`` W beats with WLAST on the last, as AXI requires.
The block ends a write burst at WLAST.

A request is outstanding from its address handshake until its last R beat or
its B response has been handshaken on ``s_axi``. An AW or AR accepted in the
cycle of a clear completes with SLVERR.

Registers
---------

Registers are 32 bits wide at word addresses. An address that is not in the
table, or whose two low bits are not zero, is unmapped. Reads of an unmapped
address return zero with ``apb_pslverr`` high, and writes to it are ignored with
``apb_pslverr`` high. Writes to a read-only register are ignored without an
error. ``apb_pstrb`` is ignored and every write updates the whole register.
Every access completes in its first access phase (``apb_pready`` is high
whenever ``psel`` and ``penable`` are high, outside reset).

======  =================  ======  =====  ===================================================================================
Offset  Name               Access  Reset  Description
======  =================  ======  =====  ===================================================================================
0x000   CTRL               RW      0x0    Bit 0 TRAIN_EN
0x004   STATUS             RO      0x0    See below
0x010   RETRAIN_THRESH     RW      4      Bits 7:0, consecutive bad flits that start a retrain
0x014   RETRAIN_LIMIT      RW      3      Bits 7:0, unrecovered retrains allowed in a row
0x018   RECOVER_FLITS      RW      64     Bits 15:0, good flits that recover a retrain
0x01C   TRAIN_TIMEOUT      RW      32768  Bits 19:0, cycles in TRAIN
0x020   ALIGN_TIMEOUT      RW      2048   Bits 15:0, cycles in ALIGN
0x024   SILENCE_TIMEOUT    RW      4096   Bits 15:0, cycles in UP without a good flit
0x028   REPLAY_TIMEOUT     RW      1024   Bits 15:0, cycles without ack progress, at least 31 plus the channel round trip
0x02C   NAK_HOLDOFF        RW      256    Bits 11:0, cycles between resends for one NAK
0x030   RESP_WEIGHT        RW      4      Bits 3:0, response messages before a waiting request (0 acts as 1)
0x040   ERR_CNT            RC      0      Bad flits, protocol errors, retrains, link failures, peer resets and illegal bursts
0x044   CNT_CORRECTED      RC      0      Bytes corrected by the FEC
0x048   CNT_BAD_FLIT       RC      0      Bad flits
0x04C   CNT_NAK_TX         RC      0      NAKs raised by the receiver
0x050   CNT_NAK_RX         RC      0      NAKs acted on
0x054   CNT_RESEND         RC      0      Flits resent
0x058   CNT_FULL_RESEND    RC      0      Full resends
0x05C   CNT_RETRAIN        RC      0      Retrains
0x060   CNT_LINK_FAIL      RC      0      Link failures, including TRAIN_EN falls
0x064   CNT_PEER_RESET     RC      0      Peer resets seen in RUN
0x068   CNT_PROTO_ERR      RC      0      Protocol errors
0x06C   CNT_ILLEGAL_BURST  RC      0      Illegal bursts on ``s_axi``
======  =================  ======  =====  ===================================================================================

Unused register bits read as zero. RC counters are 32 bits, saturate at
0xFFFFFFFF and clear when written with any value. ``ERR_CNT`` is a counter of
its own: writing it clears only ``ERR_CNT``, and events that happen in the
same cycle each count. Flits count in ``CNT_BAD_FLIT`` and
``CNT_CORRECTED`` only once the receiver is aligned, and bytes corrected in a
flit that is then found bad are not counted. A fall of ``phy_rx_valid`` in the
middle of a flit makes that flit bad. Events reach the counters one cycle after they happen, and an
event that reaches a counter in the cycle of its clearing write is lost.

``CNT_RESEND`` and ``CNT_NAK_TX`` count what the replay unit and the receiver
produce, also while no flit reaches the PHY. ``CNT_NAK_TX`` counts each change
of the receive state to a new ``nak_seq`` or mode.

STATUS fields:

====  =========  =============================================
Bits  Name       Meaning
====  =========  =============================================
0     LINK_UP    State UP and handshake RUN
1     FAILED     State FAILED
4:2   LSM_STATE  0 DISABLED, 1 TRAIN, 2 ALIGN, 3 UP, 4 FAILED
6:5   HS_STATE   Local handshake state, 0 FRESH, 1 SYNC, 2 RUN
7     EVER_UP    LINK_UP has been seen since TRAIN_EN rose
====  =========  =============================================

Unit boundaries
---------------

The units connect through the SystemVerilog interfaces in ``rtl/if``. Every
interface below is synchronous to ``clk``.

===================  ====================  =================  ============================================
Interface            Source                Destination        Contract
===================  ====================  =================  ============================================
bry_ax_if            bry_axi_sub (AW, AR)  bry_pack           valid/ready, one request per handshake
bry_wstage_if        bry_axi_sub           bry_pack           Four-entry lookahead of W staging, data and
                                                              strobes of entry 0, one pop a cycle at most
bry_rstage_if        bry_axi_mgr           bry_pack           Four-entry lookahead of R staging, data of
                                                              entry 0, one pop a cycle at most
bry_b_if             bry_axi_mgr           bry_pack           valid/ready, B staging
bry_payload_if       bry_pack              bry_replay         Row 0 then row 1 of one payload. Row 1 is
                                                              valid in the cycle after row 0 is taken and
                                                              is taken at once.
bry_flit_if          bry_replay            bry_protect        One row every cycle out of reset, rows 0 and
                                                              1 alternating, header with row 0
bry_wire_if          bry_protect           bry_lsm            Transmit halves in wire byte order, one
                                                              every cycle, halves 0 and 1 alternating
bry_wire_if          bry_lsm               bry_protect        Received halves after de-striping and
                                                              alignment. A half 0 without a half 1 in the
                                                              next cycle is a bad flit.
bry_flit_if          bry_protect           bry_reorder        Good flits only, row 0 then row 1 on
                                                              consecutive cycles
bry_event_if         every unit            bry_lsm            One-cycle event pulses for the counters
bry_peer_if          bry_reorder           replay, pack, lsm  Header of every good flit, one cycle
bry_rxstate_if       bry_reorder           bry_replay         Current ack and NAK state
bry_release_if       bry_reorder           bry_unpack         Released flits whole, at most one a cycle,
                                                              with consecutive sequence numbers, no
                                                              backpressure
bry_r_if, bry_b_if   bry_unpack            bry_axi_sub        Receive buffer heads. A handshake frees one
                                                              credit.
bry_ax_if, bry_w_if  bry_unpack            bry_axi_mgr        Receive queue heads. A handshake frees one
                                                              credit.
bry_credit_if        bry_unpack            bry_replay         Cumulative freed counts, indexed by
                                                              credit_ch
bry_link_if          bry_lsm               every unit         Clear pulse, link open, DATA allowed, full
                                                              resend pulse, handshake state, settings
===================  ====================  =================  ============================================

Inside the block a flit moves as two slot-aligned rows of eight slot
positions. Row 0 holds slots 0 to 7 and row 1 holds slots 8 to 14 in positions
0 to 6. Position 7 of row 1 is zero on every interface and carries the
flit's sequence number in the replay and reorder buffers. Only
``bry_protect`` sees wire byte order.

Protection latency
~~~~~~~~~~~~~~~~~~

``bry_protect`` has a fixed latency in both directions. A row 0 on the
transmit ``bry_flit_if`` in cycle n leaves as half 0 on the transmit
``bry_wire_if`` in cycle n+3, and half 1 follows in cycle n+4. A half 0 on
the receive ``bry_wire_if`` in cycle n is reported on ``bry_event_if`` in
cycle n+7, also when its half 1 is missing. A good flit appears as row 0 in
that cycle and as row 1 in cycle n+8. A half 1 that does not follow a half 0
is ignored and not counted.

``fec_corrected`` is the number of codewords in which one byte was corrected,
parity and CRC bytes included. It is zero for a bad flit.
