Registers are 32 bits wide at byte addresses on APB. ``PADDR[1:0]`` is ignored and bytes whose
``PSTRB`` bit is clear are not written. Fields not listed read as zero and ignore writes. The
reset value is zero unless given.

A write completes with no wait state and a read with exactly one, so PREADY is high in the first
cycle of a write's access phase and in the second cycle of a read's. A read returns the value
that the register holds in the cycle of its setup phase. An access that is offered while the
block is in reset is taken in the first cycle after the internal release, which then stands for
its setup phase (see Clock and reset in the interface specification).

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x000
     - ID
     - RO
     - minor 7:0, major 15:8, block 31:16 (0x434B)
   * - 0x004
     - NODE
     - RW
     - x 4:0, y 12:8, z 20:16
   * - 0x008
     - RING
     - RW
     - kx 5:0, ky 13:8, kz 21:16, each 1 to 32, reset 1
   * - 0x00C
     - DATELINE
     - RW
     - dx 4:0, dy 12:8, dz 20:16, the dateline link leaves coordinate D in the + direction
   * - 0x010
     - MODE
     - RW
     - adaptive_en 0 (0 ordered only, 1 adaptive above EAGER_MAX)
   * - 0x014
     - EAGER_MAX
     - RW
     - bytes 20:0, reset 4096
   * - 0x018
     - MSG_TIMEOUT
     - RW
     - cycles 23:0, zero disables the message timeout
   * - 0x01C
     - LINK_ENABLE
     - RW
     - one bit per link, 5:0
   * - 0x020
     - LINK_STATUS
     - RO
     - link l at bits 3l+2:3l: state 1:0 (0 down, 1 training, 2 up, 3 low power),
       partner_fresh 2 (the partner lost its state while this link kept its own, clear after a
       bring-up in which both ends were fresh, under Partner reset of the interface specification)
   * - 0x024
     - IRQ_STATUS
     - RW1C
     - one bit per interrupt source, 12:0
   * - 0x028
     - IRQ_ENABLE
     - RW
     - same bits as IRQ_STATUS
   * - 0x030
     - SCONN_RESET
     - WO
     - conn 5:0, clears the sequence and window state of that send connection
   * - 0x034
     - RCONN_RESET
     - WO
     - conn 5:0, clears the expected sequence number of that receive connection
   * - 0x040
     - PWR_IDLE
     - RW
     - idle cycles 15:0 before a port enters low power, zero keeps every port on
   * - 0x044
     - PWR_STATUS
     - RO
     - port p at bits 4p+1:4p: 0 on, 1 entry handshake, 2 low power, 3 waking
   * - 0x100 + 8i
     - SCONN_DST[i]
     - RW
     - x 4:0, y 12:8, z 20:16, enable 31
   * - 0x104 + 8i
     - SCONN_CFG[i]
     - RW
     - remote_conn 5:0, window 12:8 (1 to 16), gen 19:16
   * - 0x300 + 8i
     - RCONN_SRC[i]
     - RW
     - x 4:0, y 12:8, z 20:16, enable 31
   * - 0x304 + 8i
     - RCONN_CFG[i]
     - RW
     - gen 3:0, remote_conn 13:8 (the source's send connection)
   * - 0x800 + 0x20l + 4c
     - LINK_CNT[l][c]
     - RO, write clears
     - c: 0 crc_error, 1 seq_error, 2 replay, 3 retrain, 4 lost_word, 5 partner_reset,
       6 lost_packet, 7 flit_tx
   * - 0xA00 + 0x10p + 4c
     - PORT_CNT[p][c]
     - RO, write clears
     - c: 0 flit_out, 1 escape_entry, 2 stall
   * - 0xB00 + 4c
     - NI_CNT[c]
     - RO, write clears
     - c: 0 cmd_error, 1 pkt_injected, 2 read_error, 3 tx_timeout, 4 pkt_ejected, 5 drop_pkt,
       6 nack_sent, 7 write_error, 8 seq_gap, 9 rx_timeout, 10 rts_received, 11 data_drop,
       12 cts_drop
   * - 0xC00 + 0x10p + 4c
     - PWR_CNT[p][c]
     - RO, write clears
     - c: 0 lp_entry, 1 wake, 2 wake_error

ID holds the block identifier and the release number. The release is 0.9 (ID reads
0x434B_0009) until release 1.0 is named, which will read 0x434B_0100.

Counters are 32 bits and wrap. Each adds one per event, except ``drop_pkt``, which ``ck_eject``
signals as the number of packets dropped in the cycle (0 to 3) and which adds that number.
Events are registered where they enter the register block, so an event that a unit signals in
cycle t is counted, and sets its IRQ_STATUS bit, at the rising edge that ends cycle t + 1. A read
whose setup phase is in cycle s therefore returns the events signalled up to cycle s - 2. A write
to a counter clears it at the edge that ends the access phase, and an event counted at the same
edge is added after the clear.

PORT_CNT[p] counts these events.

.. list-table::
   :header-rows: 1

   * - counter
     - counted once per
   * - ``flit_out``
     - flit taken from output p
   * - ``escape_entry``
     - packet granted an E VC at output p from a VC other than E. A packet that continues or turns
       on E is not counted
   * - ``stall``
     - cycle in which a VC of input p has a packet waiting at its head and input p is granted
       nothing

``pkt_injected`` and ``pkt_ejected`` count every packet, responses included, and can add two in one
cycle.

PWR_STATUS and PWR_CNT are indexed by router port, so ports 6 and 7 are the host ports H0 and H1.
A port signals ``lp_entry`` in the cycle after it reaches state LOW and ``wake`` in the cycle
after it leaves LOW. A host port enters LOW when its router units are gated and never counts a
``wake_error``.

Interrupt sources, by IRQ_STATUS bit: 0 partner_reset, 1 lost_packet, 2 retrain, 3 lost_word,
4 cmd_error, 5 read_error, 6 tx_timeout, 7 drop_pkt, 8 nack_sent, 9 write_error, 10 seq_gap,
11 rx_timeout, 12 wake_error. A bit is set by any event of its source, on any link or port for the
link and power sources, and stays set until software writes 1 to it. Bit 7 is also set by
``cts_drop``, because a CTS that matches no waiting transfer is a packet matching no state. A
write of 1 to IRQ_STATUS clears the bit at the edge that ends the access phase, and an event that
sets its bit at that same edge leaves the bit set. ``irq`` is high while any bit is set in both
IRQ_STATUS and IRQ_ENABLE, with no register between them, so it follows a change of either
register in the cycle after the edge that made it.

An access to an unmapped address completes with PSLVERR, reads zero and writes nothing. Writes to
read-only registers are ignored without an error. SCONN_RESET and RCONN_RESET read as zero without
PSLVERR. A write to a connection table entry takes effect for the next packet, so software disables
the connection, changes its generation and resets it before reusing it.
