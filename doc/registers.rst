The registers sit on the APB port in a 64 KiB space addressed by ``paddr[15:0]``. Every register is 32 bits wide and word aligned. The tables below are the single source of the register map: the C header for software and the SystemVerilog constant package of the register block are generated from them.

Access rules
~~~~~~~~~~~~

- Every access completes with ``pready`` high in the first cycle of its access phase, except counter reads, which complete in the second cycle. ``pready`` is low during core reset. Registers are served during the init phase.
- An access to an address that is not in the tables, or whose ``paddr[1:0]`` is not zero, completes with ``pslverr`` high, reads zero and changes nothing. So do the addresses of the proxy node table range (0x3000 to 0x3FFF) and of the supervision range (0x5000 to 0x50FF) that are not in their tables, and the range reserved for the other PTP units (0x4200 to 0x4FFF, apart from the servo, best-master, generator and clock identity blocks).
- A write applies only to the bytes whose ``pstrb`` bit is set, for every writable field.
- A write to a read-only register is ignored and completes without error. Bits not listed read zero and ignore writes.
- A write to ``PORT_CTRL``, ``NODE_ADDR_HI`` or ``NODE_ADDR_LO`` of a port whose bit is set in ``COMMIT`` completes with ``pslverr`` high and changes nothing.
- ``pprot`` is ignored.

Access types used in the tables:

.. list-table::
   :header-rows: 1

   * - Type
     - Meaning
   * - RO
     - read only
   * - RW
     - read and write
   * - W1C
     - status, a written one clears the bit, an event in the same cycle wins
   * - W1S
     - a written one sets the bit and starts an action, the bit clears itself when the action is done
   * - W1P
     - a written one starts an action in the next cycle, reads zero

Address map
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Block
     - Base
     - Stride
     - Instances
     - Contents
   * - GLB
     - 0x0000
     - 0x0
     - 1
     - identification, status, interrupts, commit, global settings
   * - TIME
     - 0x0100
     - 0x0
     - 1
     - time base control and snapshot
   * - XG
     - 0x0200
     - 0x0
     - 1
     - port 4 attachment, XGMII link state and counts
   * - PORT
     - 0x1000
     - 0x40
     - 7
     - shadow set, active set and time corrections of port p at base + p x stride
   * - CNT
     - 0x2000
     - 0x80
     - 7
     - event counters of port p at base + p x stride
   * - PROXY
     - 0x3000
     - 0x0
     - 1
     - proxy node table control, entry access and counters
   * - PDELAY
     - 0x4000
     - 0x0
     - 1
     - peer delay settings of all GMII ports
   * - PDELAY_PORT
     - 0x4100
     - 0x20
     - 6
     - peer delay results and counters of GMII port p at base + p x stride
   * - PTP
     - 0x4200
     - 0x0
     - 0
     - reserved for the other PTP units, every access gets ``pslverr``
   * - SERVO
     - 0x4800
     - 0x0
     - 1
     - servo settings and status
   * - BMC
     - 0x4900
     - 0x0
     - 1
     - best-master settings, port states and counts
   * - GEN
     - 0x4A00
     - 0x0
     - 1
     - PTP generator settings and counts
   * - CLOCK
     - 0x4B00
     - 0x0
     - 1
     - clock identity of the node, shadow and active pair
   * - SUP
     - 0x5000
     - 0x0
     - 1
     - supervision frame settings and counts

Global registers
~~~~~~~~~~~~~~~~

.. list-table:: GLB
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - 31:0
     - ID
     - RO
     - 0x52535048
     - block identifier, "RSPH" in ASCII
   * - 0x004
     - VERSION
     - 15:0
     - MINOR
     - RO
     - 0x0
     - minor revision of the register map
   * -
     -
     - 31:16
     - MAJOR
     - RO
     - 0x4
     - major revision of the register map
   * - 0x008
     - STATUS
     - 0
     - INIT_DONE
     - RO
     - 0x0
     - the init phase after core reset has ended
   * -
     -
     - 1
     - COMMIT_PENDING
     - RO
     - 0x0
     - some port has a commit pending (any bit of ``COMMIT``)
   * -
     -
     - 2
     - SWEEP_BUSY
     - RO
     - 0x0
     - a domain waits for its epoch sweep (``DOMAIN.ROUND0`` or ``DOMAIN.ROUND1``)
   * -
     -
     - 14:8
     - RETIRING
     - RO
     - 0x0
     - one bit per port, the port still holds its previous active set
   * - 0x00C
     - IRQ_STATUS
     - 0
     - INIT_DONE
     - W1C
     - 0x0
     - the init phase has ended
   * -
     -
     - 1
     - COMMIT_DONE
     - W1C
     - 0x0
     - the ``COMMIT`` mask fell from non-zero to zero
   * -
     -
     - 2
     - SWEEP_DONE
     - W1C
     - 0x0
     - an epoch sweep of either domain has finished
   * -
     -
     - 3
     - COUNTER_WRAP
     - W1C
     - 0x0
     - a counter passed from 0xFFFFFFFF to zero
   * -
     -
     - 4
     - SLEW_DONE
     - W1C
     - 0x0
     - ``TIME_STATUS.SLEWING`` fell
   * -
     -
     - 5
     - LINK_FAULT
     - W1C
     - 0x0
     - ``XG_STATUS.LOCAL_FAULT`` or ``XG_STATUS.REMOTE_FAULT`` changed
   * - 0x010
     - IRQ_MASK
     - 5:0
     - ENABLE
     - RW
     - 0x0
     - a set bit lets the ``IRQ_STATUS`` bit of the same position raise ``irq``
   * - 0x014
     - COMMIT
     - 6:0
     - PORTS
     - W1S
     - 0x0
     - write a port mask to commit those ports' shadow sets, read the ports whose commit is pending
   * - 0x018
     - DOMAIN
     - 1:0
     - EPOCH0
     - RO
     - 0x0
     - current epoch of domain 0
   * -
     -
     - 9:8
     - EPOCH1
     - RO
     - 0x0
     - current epoch of domain 1
   * -
     -
     - 16
     - ROUND0
     - RO
     - 0x0
     - domain 0 epoch advanced, its sweep is not done yet
   * -
     -
     - 17
     - ROUND1
     - RO
     - 0x0
     - domain 1 epoch advanced, its sweep is not done yet
   * - 0x020
     - FORGET_TIME
     - 15:0
     - TIME
     - RW
     - 0x2626
     - duplicate forget time in units of 2^14 core cycles (9766 is 400 ms)
   * - 0x024
     - HOST_QUOTA
     - 11:0
     - CELLS
     - RW
     - 0x200
     - cells that frames from the host may hold
   * - 0x028
     - GEN_RESERVE
     - 7:0
     - CELLS
     - RW
     - 0x10
     - cells kept for the internal generators outside the local quota
   * - 0x02C
     - RING_LIMIT
     - 11:0
     - ENTRIES
     - RW
     - 0x400
     - ring queue entries per egress port at most
   * - 0x030
     - LOCAL_LIMIT
     - 11:0
     - ENTRIES
     - RW
     - 0x200
     - local queue entries per egress port at most
   * - 0x034
     - TABLE_EVICT
     - 31:0
     - COUNT
     - RO
     - 0x0
     - live duplicate-table entries replaced because all four ways of their set were taken
   * - 0x040
     - HOLD_TIME
     - 11:0
     - TIME
     - RW
     - 0x3D1
     - hold time of a two-step Sync waiting for its Follow_Up, in units of 4,096 core cycles (977 is 10 ms, 4,095 is 41.9 ms)
   * - 0x048
     - IL0_QUOTA
     - 11:0
     - CELLS
     - RW
     - 0x200
     - cells that frames from interlink 0 (port 4) may hold
   * - 0x04C
     - IL1_QUOTA
     - 11:0
     - CELLS
     - RW
     - 0x200
     - cells that frames from interlink 1 (port 5) may hold

``TABLE_EVICT`` wraps and reads zero after core reset. A read returns the evictions of every cycle before its setup phase. A new ``HOLD_TIME`` applies to every held Sync from the next tick of the hold timer.

``VERSION`` reads 4.0. Revision 4.0 replaced ``LOCAL_QUOTA``, which the host and both interlinks shared, by one quota per local source (``HOST_QUOTA`` at the same offset, ``IL0_QUOTA`` and ``IL1_QUOTA``), and added the ``XG`` block and ``IRQ_STATUS.LINK_FAULT``. Revision 3.0 moved ``CLOCK_ID_HI``, ``CLOCK_ID_LO``, ``ACTIVE_CLOCK_ID_HI`` and ``ACTIVE_CLOCK_ID_LO`` out of every GMII port into the ``CLOCK`` block, where one pair serves the whole node, and added ``CLOCK_COMMIT``. Revision 2.0 added the per-port clock identity, ``PD_MULTI_RESP``, ``SERVO_BAD_ORIGIN`` and ``LINK_TAGGED``, and removed ``BMC_CLOCK_ID_HI`` and ``BMC_CLOCK_ID_LO`` of revision 1.0. The major revision steps when a register is removed or moved, the minor one when registers or fields are only added.

Time registers
~~~~~~~~~~~~~~

.. list-table:: TIME
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x000
     - TIME_STATUS
     - 0
     - SLEWING
     - RO
     - 0x0
     - a phase slew is in progress
   * -
     -
     - 1
     - ACQUIRED
     - RO
     - 0x0
     - the PTP time was set since core reset
   * - 0x004
     - TIME_SNAP
     - 0
     - SNAP
     - W1P
     - 0x0
     - copy the residence counter and the PTP time of one cycle into the ``SNAP_*`` registers
   * - 0x008
     - TIME_SET
     - 0
     - SET
     - W1P
     - 0x0
     - step the PTP time to ``SET_SEC_HI``, ``SET_SEC_LO`` and ``SET_NS``
   * - 0x00C
     - TIME_SLEW
     - 0
     - SLEW
     - W1P
     - 0x0
     - start a phase slew of ``SLEW_OFFSET``
   * - 0x010
     - SET_SEC_HI
     - 15:0
     - SEC
     - RW
     - 0x0
     - seconds bits 47:32 of the time to set
   * - 0x014
     - SET_SEC_LO
     - 31:0
     - SEC
     - RW
     - 0x0
     - seconds bits 31:0 of the time to set
   * - 0x018
     - SET_NS
     - 31:0
     - NS
     - RW
     - 0x0
     - nanoseconds of the time to set, below 10^9
   * - 0x01C
     - FREQ_ADJ
     - 31:0
     - ADJ
     - RW
     - 0x0
     - signed rate offset of both counters in units of 2^-40
   * - 0x020
     - SLEW_OFFSET
     - 31:0
     - NS
     - RW
     - 0x0
     - signed phase correction in ns
   * - 0x024
     - SLEW_RATE
     - 15:0
     - RATE
     - RW
     - 0x100
     - largest slew as a fraction of elapsed time in units of 2^-16
   * - 0x028
     - SAMPLE_PERIOD
     - 31:0
     - NS
     - RW
     - 0x3D090
     - ns between sample pulses, aligned to the second (250,000 is 4 kHz)
   * - 0x02C
     - PULSE_WIDTH
     - 31:0
     - NS
     - RW
     - 0x3E8
     - high time of ``pps`` and ``sample_pulse`` in ns
   * - 0x040
     - SNAP_RES_HI
     - 31:0
     - RES
     - RO
     - 0x0
     - residence counter bits 63:32 at the last snapshot
   * - 0x044
     - SNAP_RES_LO
     - 31:0
     - RES
     - RO
     - 0x0
     - residence counter bits 31:0 at the last snapshot
   * - 0x048
     - SNAP_SEC_HI
     - 15:0
     - SEC
     - RO
     - 0x0
     - PTP seconds bits 47:32 at the last snapshot
   * - 0x04C
     - SNAP_SEC_LO
     - 31:0
     - SEC
     - RO
     - 0x0
     - PTP seconds bits 31:0 at the last snapshot
   * - 0x050
     - SNAP_NS
     - 31:0
     - NS
     - RO
     - 0x0
     - PTP nanoseconds at the last snapshot

A ``TIME_SNAP`` write samples both counters in the first cycle of its access phase, so a later read of the ``SNAP_*`` registers always returns one consistent time. ``TIME_SET`` and ``TIME_SLEW`` reach the time base as one-cycle pulses in the same cycle.

XGMII registers
~~~~~~~~~~~~~~~

.. list-table:: XG
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x000
     - XG_CTRL
     - 0
     - ATTACH
     - RW
     - 0x0
     - attachment of port 4: 0 GMII, 1 XGMII at 10 Gb/s
   * - 0x004
     - XG_STATUS
     - 0
     - LOCAL_FAULT
     - RO
     - 0x0
     - the XGMII receive link-fault state is local fault
   * -
     -
     - 1
     - REMOTE_FAULT
     - RO
     - 0x0
     - the XGMII receive link-fault state is remote fault
   * -
     -
     - 2
     - IDLE
     - RO
     - 0x0
     - the GMII receiver of port 4 has been closed for 96 core cycles and neither MAC holds a frame
   * -
     -
     - 8
     - RX_IN_RESET
     - RO
     - 0x0
     - the XGMII receive domain is in reset
   * -
     -
     - 9
     - TX_IN_RESET
     - RO
     - 0x0
     - the XGMII transmit domain is in reset
   * - 0x010
     - XG_LOCAL_FAULTS
     - 31:0
     - COUNT
     - RO
     - 0x0
     - times the receive link-fault state became local fault
   * - 0x014
     - XG_REMOTE_FAULTS
     - 31:0
     - COUNT
     - RO
     - 0x0
     - times the receive link-fault state became remote fault
   * - 0x018
     - XG_TX_DRAINED
     - 31:0
     - COUNT
     - RO
     - 0x0
     - frames discarded by the XGMII transmitter while it sent fault or idle

A write that changes ``XG_CTRL.ATTACH`` is refused with ``pslverr`` and changes nothing unless port 4 is out of service in its active set (``ACTIVE_CTRL.ENABLE`` of port 4 clear), no commit of port 4 is pending and ``XG_STATUS.IDLE`` is set. A write of the value it holds always completes. The status bits show the XGMII receive side whichever attachment is selected. The three counters count only while ``ATTACH`` is set, wrap, and read zero after core reset. A read returns the events of every cycle before its setup phase.

Port registers
~~~~~~~~~~~~~~

.. list-table:: PORT
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x000
     - PORT_CTRL
     - 0
     - ENABLE
     - RW
     - 0x0
     - port in service
   * -
     -
     - 1
     - CUT_THROUGH
     - RW
     - 0x1
     - ring to ring copies may leave by cut-through
   * -
     -
     - 2
     - PTP_TO_HOST
     - RW
     - 0x0
     - PTP frames received on the port are copied to the host
   * -
     -
     - 3
     - LAN
     - RW
     - 0x0
     - PRP LAN of the port, 0 is LAN A
   * -
     -
     - 6:4
     - MODE
     - RW
     - 0x0
     - mode of the port's pair: 0 HSR node, 1 PRP node, 2 HSR-SAN RedBox, 3 HSR-PRP RedBox, 4 QuadBox
   * -
     -
     - 10:8
     - DEFAULT_PRIO
     - RW
     - 0x0
     - priority of frames without a VLAN tag
   * -
     -
     - 14:12
     - NET_ID
     - RW
     - 0x0
     - HSR or PRP network identifier
   * - 0x004
     - NODE_ADDR_HI
     - 15:0
     - ADDR
     - RW
     - 0x0
     - first two bytes of the node address on the wire, the first in bits 15:8
   * - 0x008
     - NODE_ADDR_LO
     - 31:0
     - ADDR
     - RW
     - 0x0
     - last four bytes of the node address on the wire, the last in bits 7:0
   * - 0x010
     - ACTIVE_CTRL
     - 14:0
     - CTRL
     - RO
     - 0x2
     - ``PORT_CTRL`` fields of the active set, same layout
   * -
     -
     - 17:16
     - EPOCH
     - RO
     - 0x0
     - epoch of the active set
   * -
     -
     - 24
     - SET_INDEX
     - RO
     - 0x0
     - index of the active set (``cfg.idx``)
   * - 0x014
     - ACTIVE_ADDR_HI
     - 15:0
     - ADDR
     - RO
     - 0x0
     - ``NODE_ADDR_HI`` of the active set
   * - 0x018
     - ACTIVE_ADDR_LO
     - 31:0
     - ADDR
     - RO
     - 0x0
     - ``NODE_ADDR_LO`` of the active set
   * - 0x020
     - RX_LATENCY
     - 31:0
     - DELAY
     - RW
     - 0x0
     - signed receive latency in ns x 2^16, ports 0 to 5 only
   * - 0x024
     - TX_LATENCY
     - 31:0
     - DELAY
     - RW
     - 0x0
     - signed transmit latency in ns x 2^16, ports 0 to 5 only
   * - 0x028
     - LINK_DELAY
     - 31:0
     - DELAY
     - RW
     - 0x0
     - signed link delay in ns x 2^16, ports 0 to 5 only
   * - 0x02C
     - PORT_STATUS
     - 0
     - RX_RESET
     - RO
     - 0x0
     - the receive clock domain is in reset, ports 0 to 5 only
   * -
     -
     - 1
     - TX_RESET
     - RO
     - 0x0
     - the transmit clock domain is in reset, ports 0 to 5 only
   * -
     -
     - 2
     - LINK_DELAY_VALID
     - RO
     - 0x0
     - the peer delay link delay of the port is valid (``PD_VALID``), ports 0 to 5 only

The node address is ``node_addr[47:0]`` of ``cfg_port_t`` with its first byte on the wire in bits 47:40, so the address 00-15-4E-12-34-56 is written as ``NODE_ADDR_HI`` = 0x0015 and ``NODE_ADDR_LO`` = 0x4E123456. ``RX_LATENCY``, ``TX_LATENCY`` and ``LINK_DELAY`` are not shadowed. A timestamp or a correction taken five cycles or more after the access phase of the write uses the new value. Port 6 has no time corrections and no ``PORT_STATUS``, and an access to them gets ``pslverr``. After core reset both sets of every port hold the reset values of ``PORT_CTRL``, ``NODE_ADDR_HI`` and ``NODE_ADDR_LO`` with epoch 0, and set 0 is active. Offsets 0x030 to 0x03C of every port held the clock identity up to revision 2.0 and are no longer in the table, so an access to them gets ``pslverr``.

The node address of port 0's active set also gives the node's clock identity while ``ACTIVE_CLOCK_ID_HI`` and ``ACTIVE_CLOCK_ID_LO`` are zero (section Clock identity registers), so a commit of port 0 that changes its node address changes that identity too.

``PORT_STATUS`` shows the reset state of the two GMII clock domains of a port and whether its measured link delay is valid. Each bit is taken at an edge of the port clock and passes a two-flop synchronizer, so it follows the reset input by up to one port clock cycle and two to three core cycles. Both reset bits read zero for two cycles after core reset, whatever the state of the port resets.

Proxy node table registers
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: PROXY
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x000
     - PROXY_CTRL
     - 0
     - CLEAR_ALL
     - W1P
     - 0x0
     - remove every entry
   * -
     -
     - 1
     - CLEAR_PAIR0
     - W1P
     - 0x0
     - remove the entries of pair 0
   * -
     -
     - 2
     - CLEAR_PAIR1
     - W1P
     - 0x0
     - remove the entries of pair 1
   * -
     -
     - 3
     - CLEAR_ENTRY
     - W1P
     - 0x0
     - remove entry ``PROXY_INDEX``
   * - 0x004
     - PROXY_FORGET
     - 15:0
     - TIME
     - RW
     - 0x5968
     - node forget time in ticks of 2^20 core cycles (22888 is 60 s), 0 turns ageing off
   * - 0x008
     - PROXY_INDEX
     - 6:0
     - ENTRY
     - RW
     - 0x0
     - entry shown by ``PROXY_ENTRY_*`` and removed by ``CLEAR_ENTRY``
   * - 0x00C
     - PROXY_ENTRY_HI
     - 15:0
     - ADDR
     - RO
     - 0x0
     - first two bytes of the entry's address, as ``NODE_ADDR_HI``
   * -
     -
     - 16
     - PAIR
     - RO
     - 0x0
     - pair of the entry
   * -
     -
     - 31
     - VALID
     - RO
     - 0x0
     - the entry holds a proxy node
   * - 0x010
     - PROXY_ENTRY_LO
     - 31:0
     - ADDR
     - RO
     - 0x0
     - last four bytes of the entry's address, as ``NODE_ADDR_LO``
   * - 0x014
     - PROXY_ENTRY_AGE
     - 16:0
     - AGE
     - RO
     - 0x0
     - ticks started since the entry was learned or refreshed
   * - 0x018
     - PROXY_LEARN_MISS
     - 31:0
     - COUNT
     - RO
     - 0x0
     - learned sources that were not in the table, whether or not they found a free way
   * - 0x01C
     - PROXY_OVERFLOW
     - 31:0
     - COUNT
     - RO
     - 0x0
     - learned sources not stored because all four ways of their set were valid

``PROXY_LEARN_MISS`` and ``PROXY_OVERFLOW`` wrap and read zero after core reset. A read returns the events of every cycle before its setup phase. The rules of the table are in the proxy node table section of the interface specification.

Counter registers
~~~~~~~~~~~~~~~~~

.. list-table:: CNT
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x000
     - RX_GOOD
     - 31:0
     - COUNT
     - RO
     - 0x0
     - good frames received (port 6: host frames taken, those with an unknown ``TDEST`` excepted)
   * - 0x004
     - RX_FCS_ERR
     - 31:0
     - COUNT
     - RO
     - 0x0
     - frames received with an FCS mismatch
   * - 0x008
     - RX_GMII_ERR
     - 31:0
     - COUNT
     - RO
     - 0x0
     - frames received with ``gmii_rx_er`` (port 6: host frames discarded by ``TUSER``)
   * - 0x00C
     - RX_RUNT
     - 31:0
     - COUNT
     - RO
     - 0x0
     - frames shorter than 64 bytes with FCS (port 6: shorter than 14 bytes)
   * - 0x010
     - RX_OVERSIZE
     - 31:0
     - COUNT
     - RO
     - 0x0
     - frames longer than 1,536 bytes with FCS (port 6: longer than 1,518 bytes)
   * - 0x014
     - RX_OVERFLOW
     - 31:0
     - COUNT
     - RO
     - 0x0
     - frames cut by a receive FIFO overflow
   * - 0x018
     - TX_FRAMES
     - 31:0
     - COUNT
     - RO
     - 0x0
     - frames sent (port 6: frames delivered on ``m_axis``)
   * - 0x01C
     - TX_UNDERRUN
     - 31:0
     - COUNT
     - RO
     - 0x0
     - frames ended by a transmit FIFO underrun
   * - 0x020
     - TX_ERRORED
     - 31:0
     - COUNT
     - RO
     - 0x0
     - frames sent with the complement of the correct FCS
   * - 0x024
     - UNIQUE
     - 31:0
     - COUNT
     - RO
     - 0x0
     - first copies delivered or forwarded
   * - 0x028
     - DUPLICATE
     - 31:0
     - COUNT
     - RO
     - 0x0
     - duplicates discarded
   * - 0x02C
     - WRONG_LAN
     - 31:0
     - COUNT
     - RO
     - 0x0
     - PRP frames whose trailer names the other LAN
   * - 0x030
     - ERRORED
     - 31:0
     - COUNT
     - RO
     - 0x0
     - errored frames taken into the buffer, those counted by the MAC included (port 6: frames with an unknown ``TDEST``)
   * - 0x034
     - OWN
     - 31:0
     - COUNT
     - RO
     - 0x0
     - ring frames removed because this node or a proxy node sent them
   * - 0x038
     - DROP_CREDIT
     - 31:0
     - COUNT
     - RO
     - 0x0
     - destinations refused for lack of queue credit, counted at the ingress port
   * - 0x03C
     - DROP_NOCELL
     - 31:0
     - COUNT
     - RO
     - 0x0
     - frames dropped whole because no cell was free at their start
   * - 0x040
     - DROP_QUOTA
     - 31:0
     - COUNT
     - RO
     - 0x0
     - local frames dropped because the quota of their source was reached
   * - 0x044
     - TRUNCATED
     - 31:0
     - COUNT
     - RO
     - 0x0
     - frames truncated because the buffer ran out of cells
   * - 0x048
     - DROP_FULL
     - 31:0
     - COUNT
     - RO
     - 0x0
     - copies dropped at enqueue by a queue limit, counted at the egress port
   * - 0x04C
     - DROP_FLUSH
     - 31:0
     - COUNT
     - RO
     - 0x0
     - queued copies dropped because the egress port was taken out, counted at the egress port
   * - 0x050
     - RX_RESET_LOST
     - 31:0
     - COUNT
     - RO
     - 0x0
     - frames lost whole to a receive reset that fell before their first word crossed into the core (port 6: zero)
   * - 0x054
     - TX_RESET_DROP
     - 31:0
     - COUNT
     - RO
     - 0x0
     - frames handed to the port and not finished because of a transmit reset: cut on the wire, in the transmit FIFO, or taken from the queues during the reset (port 6: zero)
   * - 0x058
     - STEP_TIMEOUT
     - 31:0
     - COUNT
     - RO
     - 0x0
     - held two-step Syncs dropped because their Follow_Up did not arrive within ``HOLD_TIME``
   * - 0x05C
     - STEP_ORPHAN
     - 31:0
     - COUNT
     - RO
     - 0x0
     - Follow_Ups that matched no held Sync of their port
   * - 0x060
     - STEP_NOSLOT
     - 31:0
     - COUNT
     - RO
     - 0x0
     - two-step Syncs dropped because every hold of their port was taken
   * - 0x064
     - SUPERVISION_RX
     - 31:0
     - COUNT
     - RO
     - 0x0
     - good supervision frames taken into the buffer (port 6: zero)
   * - 0x068
     - LINK_TAGGED
     - 31:0
     - COUNT
     - RO
     - 0x0
     - good HSR-tagged frames received on a RedBox interlink and dropped (ports 0 to 3 and 6: zero)

Every counter is 32 bits, wraps, and reads zero after core reset. A counter read returns the events of every cycle before its setup phase. Events of the setup cycle and later are kept and appear in the next read. The counters are kept in a RAM, so they can't be written or cleared by software, which takes differences instead.

Peer delay registers
~~~~~~~~~~~~~~~~~~~~

.. list-table:: PDELAY
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x000
     - PD_CTRL
     - 5:0
     - ENABLE
     - RW
     - 0x0
     - one bit per GMII port, the port sends Pdelay_Req, answers Pdelay_Req and measures its link delay
   * -
     -
     - 13:8
     - OVERRIDE
     - RW
     - 0x0
     - one bit per GMII port, the transparent clock adds ``LINK_DELAY`` of the port even when the measured link delay is valid
   * - 0x004
     - PD_INTERVAL
     - 20:0
     - US
     - RW
     - 0xF4240
     - time between Pdelay_Req in microseconds of 400 core cycles (1,000,000 is 1 s), 0 acts as 1
   * - 0x008
     - PD_FILTER
     - 2:0
     - SHIFT
     - RW
     - 0x3
     - the link delay moves by the difference to each sample shifted right by ``SHIFT``
   * - 0x00C
     - PD_LOST_LIMIT
     - 7:0
     - LIMIT
     - RW
     - 0x3
     - missed exchanges in a row that make the link delay invalid, 0 acts as 1
   * - 0x010
     - PD_VALID
     - 5:0
     - VALID
     - RO
     - 0x0
     - one bit per GMII port, the measured link delay is valid

.. list-table:: PDELAY_PORT
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x000
     - PD_DELAY
     - 31:0
     - DELAY
     - RO
     - 0x0
     - filtered link delay, signed ns x 2^16
   * - 0x004
     - PD_SAMPLE
     - 31:0
     - DELAY
     - RO
     - 0x0
     - last good sample before the filter, signed ns x 2^16
   * - 0x008
     - PD_REQ_SENT
     - 31:0
     - COUNT
     - RO
     - 0x0
     - Pdelay_Req frames handed to the switch
   * - 0x00C
     - PD_RESP_RCVD
     - 31:0
     - COUNT
     - RO
     - 0x0
     - Pdelay_Resp received that matched the port's current request
   * - 0x010
     - PD_RESP_MISSED
     - 31:0
     - COUNT
     - RO
     - 0x0
     - exchanges missed (no response in time, no transmit time, sample refused, receive reset)
   * - 0x014
     - PD_TWO_STEP
     - 31:0
     - COUNT
     - RO
     - 0x0
     - matching Pdelay_Resp with the twoStepFlag set
   * - 0x018
     - PD_RESP_SENT
     - 31:0
     - COUNT
     - RO
     - 0x0
     - Pdelay_Resp frames handed to the switch
   * - 0x01C
     - PD_MULTI_RESP
     - 31:0
     - COUNT
     - RO
     - 0x0
     - exchanges that got more than one matching Pdelay_Resp

The link delay rules are in the interface specification, section Peer delay. The counters are kept in flops and wrap. They read zero after core reset, answer in the first cycle of the access phase like the other registers, and count the events of every cycle before the access phase. A set ``ENABLE`` bit starts requests at the next tick of the interval timer. A cleared bit makes the port's link delay invalid and ends its exchange at once, without counting it. The timer counts from the last tick, so a new ``PD_INTERVAL`` applies from the tick after the write, or at once when the timer has already passed the new value. The transparent clock uses a change of ``OVERRIDE`` or of the valid flag for corrections taken two cycles or more later.

Commit and epochs
~~~~~~~~~~~~~~~~~

A port's ``COMMIT`` bit is set by the write and stays set until the port copies its set. The copy waits for all of these in one cycle:

- the classifier of the port reports no frame in progress,
- the port's previous set is retired, which happens in the first cycle in which the classifier is idle and forwarding has no decision pending for a frame that started under that set,
- no epoch round of the port's domain is in progress, unless the port belongs to that round.

The domain of ports 0, 1 and 4 is domain 0 and that of ports 2, 3 and 5 is domain 1. A port whose active mode is QuadBox belongs to domain 0. Port 6 belongs to no domain, its sets carry epoch 0, and forwarding takes the epoch of a host or generator frame from the active set of port 0 (domain 0) or port 2 (domain 1).

When a port copies a set whose mode or node address differs from its active set, an epoch round starts. The epoch of the domain advances by one (modulo 4) in that cycle, and every other port of the domain gets its ``COMMIT`` bit set and joins the round. A joined port copies its active set again with the new epoch, or its shadow set if software has named it in ``COMMIT`` before it copies. A change on a port whose old or new mode is QuadBox starts a round in both domains. Both sweeps of such a round wait until every port of both pairs has retired its previous set. During a round only its ports that have not yet copied may copy, and a port named again after its copy waits for the end of the round. When every port of the domain has copied and retired its previous set, the block asks the duplicate table to sweep the old epoch, and the round ends when the sweep is done (``IRQ_STATUS.SWEEP_DONE``). So every port of a domain leaves the round with the same epoch, and at most two epochs of a domain are ever in the table.

Servo registers
~~~~~~~~~~~~~~~

.. list-table:: SERVO
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x000
     - SERVO_CTRL
     - 0
     - ENABLE
     - RW
     - 0x0
     - the servo drives ``freq_adj``, set and slew of the time base
   * -
     -
     - 1
     - STEP
     - RW
     - 0x1
     - the first acquisition after core reset steps the PTP time
   * -
     -
     - 2
     - ANY_GM
     - RW
     - 0x0
     - take the Syncs of any grandmaster
   * -
     -
     - 3
     - FROM_BMC
     - RW
     - 0x0
     - the slave ports and the grandmaster come from the best-master unit, not from ``PORTS`` and ``SERVO_GM_*``
   * -
     -
     - 13:8
     - PORTS
     - RW
     - 0x0
     - slave ports whose Syncs are used, one bit per GMII port
   * -
     -
     - 23:16
     - DOMAIN
     - RW
     - 0x0
     - domainNumber of the Syncs used
   * - 0x004
     - SERVO_GM_HI
     - 31:0
     - ID
     - RW
     - 0x0
     - grandmaster clockIdentity, bits 63:32
   * - 0x008
     - SERVO_GM_LO
     - 31:0
     - ID
     - RW
     - 0x0
     - grandmaster clockIdentity, bits 31:0
   * - 0x00C
     - SERVO_WINDOW
     - 23:0
     - CYCLES
     - RW
     - 0x10000
     - core cycles a sample waits for its partner from the other ring port
   * - 0x010
     - SERVO_KP
     - 15:0
     - GAIN
     - RW
     - 0x100
     - phase gain in units of 2^-8
   * - 0x014
     - SERVO_KI
     - 15:0
     - GAIN
     - RW
     - 0x6E
     - rate gain in units of 2^-40 per ns of offset
   * -
     -
     - 19:16
     - SHIFT
     - RW
     - 0x0
     - rate gain scale, 2^SHIFT
   * - 0x018
     - SERVO_PHASE_LIMIT
     - 14:0
     - NS
     - RW
     - 0x2710
     - offsets beyond this are slewed whole and leave the rate alone
   * - 0x01C
     - SERVO_FREQ_LIMIT
     - 30:0
     - LIMIT
     - RW
     - 0xD1B7175
     - largest magnitude of ``freq_adj`` (200 ppm), a lower value also clamps the present ``freq_adj``
   * - 0x020
     - SERVO_OFFSET
     - 31:0
     - NS
     - RO
     - 0x0
     - last combined offset in ns, signed, saturated
   * - 0x024
     - SERVO_FREQ
     - 31:0
     - FREQ_ADJ
     - RO
     - 0x0
     - ``freq_adj`` of the servo, signed, units of 2^-40
   * - 0x028
     - SERVO_SAMPLES
     - 31:0
     - COUNT
     - RO
     - 0x0
     - Sync samples used
   * - 0x02C
     - SERVO_PAIRS
     - 31:0
     - COUNT
     - RO
     - 0x0
     - offsets combined from both ring ports
   * - 0x030
     - SERVO_FU_LOST
     - 31:0
     - COUNT
     - RO
     - 0x0
     - two-step Syncs whose Follow_Up did not come before the next Sync
   * - 0x034
     - SERVO_LARGE
     - 31:0
     - COUNT
     - RO
     - 0x0
     - offsets beyond the phase limit
   * - 0x038
     - SERVO_STEPS
     - 31:0
     - COUNT
     - RO
     - 0x0
     - steps of the PTP time
   * - 0x03C
     - SERVO_BAD_ORIGIN
     - 31:0
     - COUNT
     - RO
     - 0x0
     - samples refused because their origin nanoseconds were 10^9 or more

Best-master registers
~~~~~~~~~~~~~~~~~~~~~

.. list-table:: BMC
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x000
     - BMC_CTRL
     - 0
     - ENABLE
     - RW
     - 0x0
     - the best-master unit runs
   * -
     -
     - 1
     - SLAVE_ONLY
     - RW
     - 0x0
     - this node never claims master
   * -
     -
     - 13:8
     - PORTS
     - RW
     - 0x0
     - GMII ports that take part
   * -
     -
     - 23:16
     - DOMAIN
     - RW
     - 0x0
     - domainNumber of the Announces compared
   * - 0x00C
     - BMC_DATASET
     - 7:0
     - PRIORITY1
     - RW
     - 0x80
     - priority1 of this node
   * -
     -
     - 15:8
     - CLOCK_CLASS
     - RW
     - 0xF8
     - clockClass of this node
   * -
     -
     - 23:16
     - CLOCK_ACCURACY
     - RW
     - 0xFE
     - clockAccuracy of this node
   * -
     -
     - 31:24
     - PRIORITY2
     - RW
     - 0x80
     - priority2 of this node
   * - 0x010
     - BMC_VARIANCE
     - 15:0
     - VARIANCE
     - RW
     - 0xFFFF
     - offsetScaledLogVariance of this node
   * - 0x014
     - BMC_TICK
     - 15:0
     - CYCLES
     - RW
     - 0x9C3F
     - core cycles per tick, minus one (100 us)
   * - 0x018
     - BMC_QUAL
     - 15:0
     - TICKS
     - RW
     - 0x9C40
     - foreign master qualification window
   * - 0x01C
     - BMC_TIMEOUT
     - 15:0
     - TICKS
     - RW
     - 0x7530
     - Announce receipt timeout
   * - 0x020
     - BMC_HOLDOFF
     - 15:0
     - TICKS
     - RW
     - 0x2710
     - holdoff before a claim of master and between two state changes of a port
   * - 0x024
     - BMC_SWEEP
     - 7:0
     - TICKS
     - RW
     - 0x63
     - ticks between sweeps, minus one
   * - 0x028
     - BMC_BUCKET
     - 7:0
     - SIZE
     - RW
     - 0x8
     - tokens a port's bucket holds at most, one used by each Announce of a new sender that does not rank above the port's entries
   * -
     -
     - 31:16
     - TICKS
     - RW
     - 0x9C4
     - ticks per token (0 acts as 1)
   * - 0x02C
     - BMC_STATE
     - 17:0
     - PORTS
     - RO
     - 0x0
     - state of GMII port p in bits 3p+2:3p (0 DISABLED, 1 LISTENING, 2 MASTER, 3 SLAVE, 4 PASSIVE), DISABLED until the first sweep after ``ENABLE`` is set
   * -
     -
     - 24
     - GRANDMASTER
     - RO
     - 0x0
     - this node is grandmaster
   * - 0x030
     - BMC_GM_HI
     - 31:0
     - ID
     - RO
     - 0x0
     - grandmasterIdentity in use, bits 63:32
   * - 0x034
     - BMC_GM_LO
     - 31:0
     - ID
     - RO
     - 0x0
     - grandmasterIdentity in use, bits 31:0
   * - 0x038
     - BMC_TAKEN
     - 31:0
     - COUNT
     - RO
     - 0x0
     - Announces compared
   * - 0x03C
     - BMC_RATE_DROPS
     - 31:0
     - COUNT
     - RO
     - 0x0
     - Announces of new senders dropped for an empty bucket (an Announce from a sender in the port's table or ranking above its entries is never dropped)
   * - 0x040
     - BMC_CHANGES
     - 31:0
     - COUNT
     - RO
     - 0x0
     - port state changes
   * - 0x044
     - BMC_GM_CHANGES
     - 31:0
     - COUNT
     - RO
     - 0x0
     - changes of the grandmaster identity in use

The grandmaster identity in use is the node's clock identity while the node is grandmaster (every port of ``BMC_PORTS`` in MASTER), the grandmasterIdentity of the best foreign master of the last decision that made a port SLAVE while any port is SLAVE, and zero otherwise. ``BMC_GM_HI`` and ``BMC_GM_LO`` read it, and ``BMC_GM_CHANGES`` counts every change of it once. While the node is grandmaster, a ``CLOCK_COMMIT`` that changes the node's clock identity therefore counts once, and one that leaves the identity as it was counts nothing, for example a commit of the value in use, or of zero while the EUI-64 of port 0's node address is in use. A commit while a port is SLAVE counts nothing either. When the grandmaster's entries time out and the decision is that this node claims master, the ports stay SLAVE until that decision has held for ``BMC_HOLDOFF_TICKS`` (Best master design note, section Port states), and the identity in use stays the lost grandmaster's until the ports change. A failover to another master or to this node therefore counts once. The identity in use falls to zero only when no port is SLAVE and the node is not grandmaster, for example when the ports turn LISTENING with ``SLAVE_ONLY`` set, and that change counts once too.

Generator registers
~~~~~~~~~~~~~~~~~~~

.. list-table:: GEN
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x000
     - GEN_CTRL
     - 0
     - ENABLE
     - RW
     - 0x0
     - Announce and Sync are generated for the ports in MASTER state
   * -
     -
     - 1
     - TWO_STEP
     - RW
     - 0x0
     - Syncs are two-step, each followed by a Follow_Up
   * -
     -
     - 7:4
     - TRANSPORT
     - RW
     - 0x0
     - transportSpecific of generated messages
   * -
     -
     - 15:8
     - SYNC_LOG
     - RW
     - 0x0
     - logMessageInterval of Sync
   * -
     -
     - 23:16
     - ANNOUNCE_LOG
     - RW
     - 0x0
     - logMessageInterval of Announce
   * -
     -
     - 31:24
     - DOMAIN
     - RW
     - 0x0
     - domainNumber of generated messages
   * - 0x004
     - GEN_SYNC_PERIOD
     - 31:0
     - CYCLES
     - RW
     - 0x17D78400
     - core cycles between Syncs, zero for none
   * - 0x008
     - GEN_ANNOUNCE_PERIOD
     - 31:0
     - CYCLES
     - RW
     - 0x17D78400
     - core cycles between Announces, zero for none
   * - 0x00C
     - GEN_DST_MAC_HI
     - 15:0
     - ADDR
     - RW
     - 0x11B
     - destination address, first two bytes
   * - 0x010
     - GEN_DST_MAC_LO
     - 31:0
     - ADDR
     - RW
     - 0x19000000
     - destination address, last four bytes
   * - 0x014
     - GEN_SRC_MAC_HI
     - 15:0
     - ADDR
     - RW
     - 0x0
     - source address, first two bytes
   * - 0x018
     - GEN_SRC_MAC_LO
     - 31:0
     - ADDR
     - RW
     - 0x0
     - source address, last four bytes
   * - 0x01C
     - GEN_ANNOUNCE
     - 15:0
     - FLAGS
     - RW
     - 0x8
     - flagField of Announce (PTP_TIMESCALE set)
   * -
     -
     - 31:16
     - UTC_OFFSET
     - RW
     - 0x25
     - currentUtcOffset
   * - 0x020
     - GEN_TIME_SOURCE
     - 7:0
     - SOURCE
     - RW
     - 0xA0
     - timeSource of Announce (internal oscillator)
   * - 0x024
     - GEN_SYNC_SENT
     - 31:0
     - COUNT
     - RO
     - 0x0
     - Sync frames sent
   * - 0x028
     - GEN_ANNOUNCE_SENT
     - 31:0
     - COUNT
     - RO
     - 0x0
     - Announce frames sent
   * - 0x02C
     - GEN_LATE
     - 31:0
     - COUNT
     - RO
     - 0x0
     - messages skipped because the previous one of their kind (a two-step Sync with its Follow_Ups) was still being sent
   * - 0x030
     - GEN_FOLLOW_UP_SENT
     - 31:0
     - COUNT
     - RO
     - 0x0
     - Follow_Up frames sent

The counters of the servo, best-master and generator blocks are 32 bits, wrap, read zero after core reset, and count the events of every cycle before the access phase of a read. The generator writes the node's clock identity (section Clock identity registers) and the dataset of the ``BMC_*`` registers into its Announces and sourcePortIdentity. A write to a setting applies from the next cycle.

Clock identity registers
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: CLOCK
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x000
     - CLOCK_ID_HI
     - 31:0
     - ID
     - RW
     - 0x0
     - clockIdentity bytes 0 to 3 of the shadow pair, byte 0 in bits 31:24
   * - 0x004
     - CLOCK_ID_LO
     - 31:0
     - ID
     - RW
     - 0x0
     - clockIdentity bytes 4 to 7 of the shadow pair, byte 7 in bits 7:0
   * - 0x008
     - ACTIVE_CLOCK_ID_HI
     - 31:0
     - ID
     - RO
     - 0x0
     - ``CLOCK_ID_HI`` of the active pair
   * - 0x00C
     - ACTIVE_CLOCK_ID_LO
     - 31:0
     - ID
     - RO
     - 0x0
     - ``CLOCK_ID_LO`` of the active pair
   * - 0x010
     - CLOCK_COMMIT
     - 0
     - COMMIT
     - W1P
     - 0x0
     - copy the shadow pair into the active pair

The node has one clockIdentity, byte 0 first on the wire. Peer delay, the best-master unit, the generator and the servo all use it, and the portIdentity of GMII port p is that identity with portNumber p + 1. Software writes the shadow pair (``CLOCK_ID_HI`` and ``CLOCK_ID_LO``) in any order and at any time, and nothing uses it until a ``CLOCK_COMMIT`` write copies both words into the active pair in the cycle after its setup phase. A read of ``ACTIVE_CLOCK_ID_HI`` or ``ACTIVE_CLOCK_ID_LO`` after that write returns the new value. The four PTP units take the active pair through one register, so they all change to the new identity in the same cycle, two cycles after the setup phase of the ``CLOCK_COMMIT`` write. A commit never waits and never gets ``pslverr``, and it starts no epoch round. Both pairs are zero after core reset.

An active pair of zero stands for the EUI-64 formed from the node address of port 0's active set: bytes 0 to 2 of the address, 0xFF, 0xFE, then bytes 3 to 5. So 00-15-4E-12-34-56 gives 00-15-4E-FF-FE-12-34-56. While the pair is zero, a commit of port 0 that changes its node address changes the clock identity in the same way, two cycles after port 0 copies its set. The node addresses of the other ports never enter the identity.

What a change does to an exchange or a message in flight is given in the interface specification, section Clock identity.

Supervision registers
~~~~~~~~~~~~~~~~~~~~~

.. list-table:: SUP
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x000
     - SUP_CTRL
     - 0
     - ENABLE0
     - RW
     - 0x0
     - pair 0 sends supervision frames
   * -
     -
     - 1
     - ENABLE1
     - RW
     - 0x0
     - pair 1 sends supervision frames
   * - 0x004
     - SUP_INTERVAL
     - 23:0
     - US
     - RW
     - 0x1E8480
     - microseconds between rounds (2,000,000 is 2 s), 0 acts as 1
   * - 0x008
     - SUP_DST
     - 7:0
     - LOW
     - RW
     - 0x0
     - last byte of the destination address 01-15-4E-00-01-xx
   * - 0x00C
     - SUP_TO_HOST
     - 5:0
     - PORTS
     - RW
     - 0x3F
     - supervision frames received on GMII port p reach the host when bit p is set
   * - 0x010
     - SUP_SENT0
     - 31:0
     - COUNT
     - RO
     - 0x0
     - supervision frames of pair 0 taken by the local frame mux
   * - 0x014
     - SUP_SENT1
     - 31:0
     - COUNT
     - RO
     - 0x0
     - supervision frames of pair 1 taken by the local frame mux
   * - 0x018
     - SUP_LATE
     - 31:0
     - COUNT
     - RO
     - 0x0
     - ticks dropped for a pair whose previous round was still waiting or running

The rules of supervision are in the interface specification, section Supervision frames. The settings are not shadowed, and a write applies from the next cycle. A new ``SUP_INTERVAL`` applies from the tick after the write, or at the next microsecond when the timer has already passed the new value. The counters are 32 bits, wrap, read zero after core reset, and count the events of every cycle before the access phase of a read.
