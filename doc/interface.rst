=================================
Ivrea-L2 Interface Specification
=================================

1 Overview
==========

Ivrea-L2 is an inclusive, directory-based shared L2 cache for up to sixteen MESI L1 caches
in database query engines. Lines are 64 bytes. The default build holds 2 MiB in eight banks
of 256 sets by 16 ways. Besides coherent line requests, the cache walks hash-table buckets,
performs 64-bit atomics, pins lines with reference counts and serves host DMA. Two AXI4
256-bit masters reach card memory, an AXI4 256-bit slave serves the host, and an APB slave
holds the registers.

The block runs on one clock (``clk``) and has one active-low reset (``rst_n``). There is one
clock domain and no clock-domain crossing.

This document specifies everything seen at the ports and registers.

2 Build Parameters
==================

2.1 Parameters
--------------

The block is built with the parameters below. Every other size is fixed or derived.

.. list-table::
   :header-rows: 1
   :widths: 20 15 30 35

   * - Parameter
     - Default
     - Supported range
     - Meaning
   * - ``NUM_PORTS``
     - 16
     - 4 to 16
     - engine ports
   * - ``NUM_BANKS``
     - 8
     - 2, 4 or 8
     - cache banks
   * - ``NUM_WAYS``
     - 16
     - 8 to 16
     - ways per set
   * - ``NUM_MSHRS``
     - 16
     - 4 to 16
     - transaction entries per bank
   * - ``NUM_SETS``
     - 256
     - 16, 32, 64, 128 or 256
     - sets per bank

The derived values below are used throughout this document.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Name
     - Value
     - Meaning
   * - ``BANK_BITS``
     - log2(``NUM_BANKS``)
     - line-address bits that select the bank
   * - ``SET_BITS``
     - log2(``NUM_SETS``)
     - line-address bits that select the set
   * - Capacity
     - ``NUM_BANKS`` x ``NUM_SETS`` x ``NUM_WAYS`` x 64 bytes
     - 2 MiB in the default build
   * - Transaction entries
     - ``NUM_BANKS`` x ``NUM_MSHRS``
     - misses that can be outstanding at once (128 in the default build)

The fixed sizes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Name
     - Value
     - Meaning
   * - Address width
     - 40
     - byte address on every port
   * - Line address width
     - 34
     - byte address bits 39 to 6
   * - ``REQ_CREDITS``
     - 4
     - request beats buffered per engine port
   * - Request IDs
     - 32
     - per engine port
   * - Hash tables
     - 16
     - table descriptors
   * - Partition classes
     - 4
     - way-partition classes
   * - Pin table entries
     - 256
     - per bank
   * - Write-back buffer
     - 8
     - lines per bank
   * - Error log
     - 16
     - entries

2.2 Builds
----------

Four builds are shipped. They are listed below, and the tests also run further sizes within the
supported ranges.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 10 10 14 30

   * - Build
     - Ports
     - Banks
     - Ways
     - MSHRs
     - Sets
     - Use
   * - default
     - 16
     - 8
     - 16
     - 16
     - 256
     - full size, 2 MiB
   * - performance
     - 16
     - 8
     - 16
     - 16
     - 32
     - performance targets (section 16)
   * - layout
     - 4
     - 2
     - 16
     - 16
     - 32
     - placement and routing, 32 KiB per bank
   * - small
     - 4
     - 2
     - 8
     - 4
     - 16
     - corner-case tests and formal proofs

2.3 Address Mapping
-------------------

Every address is a 40-bit byte address. A line address is the byte address shifted right by
six. A line is held by one bank, and within it by one set, as listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Line-address bits
   * - Bank
     - ``line[BANK_BITS-1:0]``
   * - Set within the bank
     - ``line[BANK_BITS+SET_BITS-1:BANK_BITS]``
   * - Memory master (section 11)
     - ``line[BANK_BITS]``

3 Ports
=======

3.1 Clock, Reset and Interrupt
------------------------------

The global signals are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 12 10 58

   * - Signal
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 400 MHz reference
   * - ``rst_n``
     - in
     - 1
     - reset, active low, asynchronous assertion (section 15)
   * - ``irq``
     - out
     - 1
     - interrupt, active high, level (section 14.9)

3.2 Engine Ports
----------------

Each engine port ``p`` (0 to ``NUM_PORTS`` - 1) has five channels. Every signal below is an
array indexed by port, so ``eng_req_valid[p]`` belongs to port ``p``. Directions are seen
from the block.

The request channel carries one beat per cycle and is flow-controlled by credits. Its
signals are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``eng_req_valid``
     - in
     - 1
     - a request beat is present
   * - ``eng_req_opcode``
     - in
     - 4
     - opcode (section 4.1)
   * - ``eng_req_id``
     - in
     - 5
     - request ID
   * - ``eng_req_addr``
     - in
     - 40
     - byte address (section 5.3)
   * - ``eng_req_table``
     - in
     - 4
     - hash table number, hash operations only
   * - ``eng_req_atomic_op``
     - in
     - 4
     - atomic operation (section 4.2), Atomic only
   * - ``eng_req_pin``
     - in
     - 1
     - pin flag, ReadShared, ReadUnique and Probe only
   * - ``eng_req_data``
     - in
     - 256
     - beat data (section 5.3)
   * - ``eng_req_credit``
     - out
     - 1
     - one-cycle pulse, one request beat credit returned

The response channel carries one beat per cycle with a valid and ready handshake. Its
signals are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``eng_rsp_valid``
     - out
     - 1
     - a response beat is present
   * - ``eng_rsp_ready``
     - in
     - 1
     - the engine takes the beat
   * - ``eng_rsp_id``
     - out
     - 5
     - request ID of the request answered
   * - ``eng_rsp_opcode``
     - out
     - 4
     - opcode of the request answered, as sent
   * - ``eng_rsp_result``
     - out
     - 4
     - result code (section 4.3)
   * - ``eng_rsp_state``
     - out
     - 2
     - MESI state granted (section 4.4)
   * - ``eng_rsp_pin_status``
     - out
     - 2
     - pin outcome (section 4.6)
   * - ``eng_rsp_last``
     - out
     - 1
     - last beat of the response
   * - ``eng_rsp_poison``
     - out
     - 4
     - bit ``i`` set when 64-bit word ``i`` of the beat (bytes 8i to 8i+7) is poisoned
   * - ``eng_rsp_data``
     - out
     - 256
     - beat data (section 5.4)

The snoop channel carries snoops to the engine with a valid and ready handshake. Its
signals are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``eng_snp_valid``
     - out
     - 1
     - a snoop is present
   * - ``eng_snp_ready``
     - in
     - 1
     - the engine takes the snoop
   * - ``eng_snp_kind``
     - out
     - 1
     - snoop kind (section 4.5)
   * - ``eng_snp_line``
     - out
     - 34
     - line address snooped

The snoop-answer channel carries the engine's answers with a valid and ready handshake. Its
signals are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``eng_snpr_valid``
     - in
     - 1
     - an answer beat is present
   * - ``eng_snpr_ready``
     - out
     - 1
     - the block takes the beat
   * - ``eng_snpr_line``
     - in
     - 34
     - line address of the snoop answered
   * - ``eng_snpr_state``
     - in
     - 2
     - MESI state the engine held when the snoop arrived
   * - ``eng_snpr_last``
     - in
     - 1
     - last beat of the answer
   * - ``eng_snpr_data``
     - in
     - 256
     - line data, answers of state M only

On every valid and ready channel of an engine port, in either direction, a beat stays valid
and unchanged until it is taken.

3.3 Memory Masters
------------------

The two memory masters ``m0_axi_*`` and ``m1_axi_*`` are AXI4 masters with 40-bit addresses,
256-bit data and 8-bit IDs. Each has the signals below, shown for master 0.

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``m0_axi_awvalid``, ``m0_axi_awready``
     - out, in
     - 1, 1
     - write address handshake
   * - ``m0_axi_awid``
     - out
     - 8
     - write ID (section 11.2)
   * - ``m0_axi_awaddr``
     - out
     - 40
     - line byte address, 64-byte aligned
   * - ``m0_axi_awlen``, ``m0_axi_awsize``, ``m0_axi_awburst``
     - out
     - 8, 3, 2
     - always 1, 5 and INCR
   * - ``m0_axi_awcache``, ``m0_axi_awprot``
     - out
     - 4, 3
     - always 4'b0011 and 3'b000
   * - ``m0_axi_wvalid``, ``m0_axi_wready``
     - out, in
     - 1, 1
     - write data handshake
   * - ``m0_axi_wdata``, ``m0_axi_wstrb``, ``m0_axi_wlast``
     - out
     - 256, 32, 1
     - write data, strobes always all ones
   * - ``m0_axi_wuser``
     - out
     - 1
     - poison bit of the beat (section 11.3)
   * - ``m0_axi_bvalid``, ``m0_axi_bready``
     - in, out
     - 1, 1
     - write response handshake
   * - ``m0_axi_bid``, ``m0_axi_bresp``
     - in
     - 8, 2
     - write response ID and status
   * - ``m0_axi_arvalid``, ``m0_axi_arready``
     - out, in
     - 1, 1
     - read address handshake
   * - ``m0_axi_arid``
     - out
     - 8
     - read ID (section 11.2)
   * - ``m0_axi_araddr``
     - out
     - 40
     - line byte address, 64-byte aligned
   * - ``m0_axi_arlen``, ``m0_axi_arsize``, ``m0_axi_arburst``
     - out
     - 8, 3, 2
     - always 1, 5 and INCR
   * - ``m0_axi_arcache``, ``m0_axi_arprot``
     - out
     - 4, 3
     - always 4'b0011 and 3'b000
   * - ``m0_axi_rvalid``, ``m0_axi_rready``
     - in, out
     - 1, 1
     - read data handshake
   * - ``m0_axi_rid``, ``m0_axi_rdata``, ``m0_axi_rresp``, ``m0_axi_rlast``
     - in
     - 8, 256, 2, 1
     - read data

3.4 Host Slave
--------------

The host slave ``s_axi_*`` is an AXI4 slave with 40-bit addresses, 256-bit data and 8-bit
IDs. Its signals are listed below. It has no user signals.

.. list-table::
   :header-rows: 1
   :widths: 36 8 10 46

   * - Signal
     - Dir
     - Width
     - Description
   * - ``s_axi_awvalid``, ``s_axi_awready``
     - in, out
     - 1, 1
     - write address handshake
   * - ``s_axi_awid``, ``s_axi_awaddr``
     - in
     - 8, 40
     - write ID and byte address
   * - ``s_axi_awlen``, ``s_axi_awsize``, ``s_axi_awburst``
     - in
     - 8, 3, 2
     - burst length minus one, beat size, burst type
   * - ``s_axi_awcache``, ``s_axi_awprot``
     - in
     - 4, 3
     - ignored
   * - ``s_axi_wvalid``, ``s_axi_wready``
     - in, out
     - 1, 1
     - write data handshake
   * - ``s_axi_wdata``, ``s_axi_wstrb``, ``s_axi_wlast``
     - in
     - 256, 32, 1
     - write data
   * - ``s_axi_bvalid``, ``s_axi_bready``
     - out, in
     - 1, 1
     - write response handshake
   * - ``s_axi_bid``, ``s_axi_bresp``
     - out
     - 8, 2
     - write response ID and status
   * - ``s_axi_arvalid``, ``s_axi_arready``
     - in, out
     - 1, 1
     - read address handshake
   * - ``s_axi_arid``, ``s_axi_araddr``
     - in
     - 8, 40
     - read ID and byte address
   * - ``s_axi_arlen``, ``s_axi_arsize``, ``s_axi_arburst``
     - in
     - 8, 3, 2
     - burst length minus one, beat size, burst type
   * - ``s_axi_arcache``, ``s_axi_arprot``
     - in
     - 4, 3
     - ignored
   * - ``s_axi_rvalid``, ``s_axi_rready``
     - out, in
     - 1, 1
     - read data handshake
   * - ``s_axi_rid``, ``s_axi_rdata``, ``s_axi_rresp``, ``s_axi_rlast``
     - out
     - 8, 256, 2, 1
     - read data

3.5 Register Bus
----------------

The register slave is APB4 with a 16-bit address and 32-bit data. Its signals are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - transfer control
   * - ``apb_paddr``
     - in
     - 16
     - byte address of the register
   * - ``apb_pwdata``, ``apb_pstrb``
     - in
     - 32, 4
     - write data and byte strobes
   * - ``apb_pprot``
     - in
     - 3
     - ignored
   * - ``apb_prdata``
     - out
     - 32
     - read data
   * - ``apb_pready``
     - out
     - 1
     - transfer complete
   * - ``apb_pslverr``
     - out
     - 1
     - transfer error

4 Encodings
===========

4.1 Opcodes
-----------

The engine opcodes are listed below with the beats of the request and of its response. A
value from 12 to 15 is an unknown opcode (section 5.6).

.. list-table::
   :header-rows: 1
   :widths: 10 18 12 60

   * - Value
     - Opcode
     - Request beats
     - Response
   * - 0
     - ReadShared
     - 1
     - two data beats, state S or E
   * - 1
     - ReadUnique
     - 1
     - two data beats, state E
   * - 2
     - Upgrade
     - 1
     - one beat without data and state E, or two data beats and state E when the engine is
       no longer a sharer
   * - 3
     - WriteBack
     - 2
     - one beat, acknowledge
   * - 4
     - Evict
     - 1
     - one beat, acknowledge
   * - 5
     - Probe
     - 1
     - one beat, result, payload and version
   * - 6
     - Insert
     - 1
     - one beat, result, payload and version
   * - 7
     - UpsertAdd
     - 1
     - one beat, result, payload and version
   * - 8
     - Delete
     - 1
     - one beat, result, payload and version
   * - 9
     - PIN
     - 1
     - one beat, result
   * - 10
     - UNPIN
     - 1
     - one beat, result
   * - 11
     - Atomic
     - 1
     - one beat, result and old value

4.2 Atomic Operations
---------------------

The atomic operation codes carried in ``eng_req_atomic_op`` are listed below. ``old`` is the
64-bit word at the address, ``op`` the operand and ``cmp`` the compare value. Every
operation returns ``old``. Values 10 to 15 are unknown and answered as an unknown opcode.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Value
     - Name
     - New value of the word
   * - 0
     - ADD
     - ``old + op``, wrapping modulo 2\ :sup:`64`
   * - 1
     - AND
     - ``old & op``
   * - 2
     - OR
     - ``old | op``
   * - 3
     - XOR
     - ``old ^ op``
   * - 4
     - SWAP
     - ``op``
   * - 5
     - CAS
     - ``op`` when ``old == cmp``, otherwise ``old`` (the word is not written)
   * - 6
     - SMIN
     - the smaller of ``old`` and ``op`` as signed 64-bit integers
   * - 7
     - SMAX
     - the larger of ``old`` and ``op`` as signed 64-bit integers
   * - 8
     - UMIN
     - the smaller of ``old`` and ``op`` as unsigned 64-bit integers
   * - 9
     - UMAX
     - the larger of ``old`` and ``op`` as unsigned 64-bit integers

4.3 Result Codes
----------------

The result codes returned in ``eng_rsp_result`` are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Value
     - Result
     - Meaning
   * - 0
     - OK
     - coherent request, PIN, UNPIN or Atomic completed
   * - 1
     - HIT
     - key found
   * - 2
     - MISS
     - key not found
   * - 3
     - INSERTED
     - key added to the table
   * - 4
     - EXISTS
     - Insert of a key already present, table unchanged
   * - 5
     - TABLE_FULL
     - a new overflow bucket was needed and the bank's part of the overflow region is used up
   * - 6
     - CHAIN_LIMIT
     - a new overflow bucket was needed and the chain already has the depth limit
   * - 7
     - POISON
     - an uncorrectable error or a corrupt chain pointer was met, nothing was changed
   * - 8
     - ERROR
     - the request was refused (section 5.6, section 10.1)
   * - 9
     - PIN_REFUSED
     - PIN refused (section 10.1)

4.4 MESI States
---------------

MESI states in ``eng_rsp_state`` and ``eng_snpr_state`` are encoded as below. The block
grants S and E only. An engine moves a line from E to M silently when it writes it.

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - Value
     - State
     - Meaning
   * - 0
     - I
     - invalid, also the state of every response that grants no line
   * - 1
     - S
     - shared, clean
   * - 2
     - E
     - exclusive, clean
   * - 3
     - M
     - modified

4.5 Snoop Kinds
---------------

The snoop kinds in ``eng_snp_kind`` are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Value
     - Kind
     - Engine action
   * - 0
     - Invalidate
     - the engine drops the line and answers with the state it held
   * - 1
     - Downgrade
     - the engine keeps the line in S and answers with the state it held

4.6 Pin Status
--------------

The pin outcomes in ``eng_rsp_pin_status`` are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Value
     - Status
     - Meaning
   * - 0
     - NONE
     - no pin was attempted
   * - 1
     - PINNED
     - the line gained one reference
   * - 2
     - REFUSED
     - the pin was refused (section 10.1)

5 Engine Port Protocol
======================

5.1 Credits
-----------

Every request beat, including each beat of a WriteBack, needs one credit. An engine holds
no credit after reset. When initialization ends (section 15), every port returns
``REQ_CREDITS`` (4) credits as four ``eng_req_credit`` pulses. After that the port returns
one credit for every beat that leaves its request buffer, and for every beat that took a
credit and was then dropped. ``eng_req_credit`` is high for one cycle per credit, at most once
per cycle. The engine may send a beat in any cycle in which it holds a credit, and the beat
uses the credit.

A beat sent while the engine holds no credit is dropped and logged as ``NO_CREDIT``
(section 14.7). No credit is returned for it.

A request is accepted in the cycle its first beat is taken with a credit. It takes its place
in the global order (section 7.1) in the cycle its last beat is taken with a credit, which for
a one-beat request is the same cycle. The two beats of a WriteBack must be sent as consecutive
beats of the port, with any number of idle cycles between them but no other beat, so the
port's issue order is unchanged. Beat 1 repeats the opcode, ID and address of beat 0, and the
port uses those of beat 0. A beat sent without a credit between them is dropped and logged as
any other, and the WriteBack still waits for its second credited beat.

5.2 Request IDs
---------------

Each port has 32 request IDs. An ID is in use from the acceptance of its request until the
engine accepts the last beat of its response (``eng_rsp_valid``, ``eng_rsp_ready`` and
``eng_rsp_last`` high). It may be used again from the next cycle. A request whose ID is in
use is dropped, every credit of its beats is returned, it gets no response and it is logged
as ``DUP_ID``. The request that holds the ID is not affected. Every request that is not
dropped gets exactly one response.

5.3 Request Fields
------------------

The fields that each opcode uses are listed below. A field not named for an opcode is
ignored.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Opcode
     - Fields used
   * - ReadShared, ReadUnique
     - ``eng_req_addr[39:6]`` line address, ``eng_req_pin`` pin flag
   * - Upgrade, Evict
     - ``eng_req_addr[39:6]`` line address
   * - WriteBack
     - ``eng_req_addr[39:6]`` line address, ``eng_req_data`` bytes 0 to 31 of the line in
       beat 0 and bytes 32 to 63 in beat 1
   * - Probe
     - ``eng_req_table``, key, ``eng_req_pin`` pin flag
   * - Insert, UpsertAdd
     - ``eng_req_table``, key, value (the payload to insert, or the delta to add)
   * - Delete
     - ``eng_req_table``, key
   * - PIN, UNPIN
     - ``eng_req_addr[39:6]`` line address
   * - Atomic
     - ``eng_req_addr`` byte address of a 64-bit word (``eng_req_addr[2:0]`` must be zero),
       ``eng_req_atomic_op``, operand, compare value (CAS only)

The positions of the data fields in ``eng_req_data`` are listed below. Byte ``i`` of a field
is ``eng_req_data[8i+7:8i]`` counted from the field's lowest bit, and integers are little
endian.

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Field
     - Bits
     - Notes
   * - Key
     - ``[63:0]`` or ``[127:0]``
     - 8 bytes for 8-byte-key tables (bits 127 to 64 ignored), 16 bytes otherwise
   * - Value (payload or delta)
     - ``[191:128]``
     - 64-bit integer
   * - Atomic operand
     - ``[63:0]``
     - 64-bit integer
   * - Atomic compare value
     - ``[127:64]``
     - 64-bit integer, CAS only

Bits not named for an opcode are ignored.

5.4 Responses
-------------

A response has one or two beats, and its beats are sent contiguously. Every beat of a
response carries the same ID, opcode, result, state and pin status, and ``eng_rsp_last`` is
high on the last beat only. The responses of a port's hash operations are returned in the
order in which the operations were accepted at that port. A hash operation answered ERROR by
the port itself (section 5.6) is outside this order. Every other response may be returned in
any order, and is never held until a hash operation has been answered.

A data response carries the line in two beats, bytes 0 to 31 in beat 0 and bytes 32 to 63 in
beat 1. Its result is OK. A poisoned 64-bit word is flagged in ``eng_rsp_poison`` and its
data has no meaning. The response data fields of the one-beat responses are listed below.
Bits not listed are zero, and ``eng_rsp_poison`` is zero on a one-beat response.

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Response
     - Bits
     - Contents
   * - Hash operation
     - ``[63:0]``
     - payload (section 8.5)
   * -
     - ``[95:64]``
     - bucket version (section 8.5)
   * - Atomic
     - ``[63:0]``
     - old value of the word, zero when the result is not OK
   * - Upgrade without data, WriteBack, Evict, PIN, UNPIN, ERROR
     - none
     - all data bits zero

``eng_rsp_state`` is the granted state for ReadShared, ReadUnique and Upgrade, and I for every
other response. ``eng_rsp_pin_status`` is NONE unless the request was a PIN or carried the pin
flag (section 10.1).

5.5 Snoops and Answers
----------------------

The block sends a snoop to an engine to take back or share a line. At most one snoop per line
is outstanding at a port, and snoops to different lines may be outstanding together. The
engine answers every snoop exactly once, in any order and after any delay, with the line
address of the snoop and the state it held when the snoop arrived.

An answer of state M carries the line in two beats, bytes 0 to 31 then bytes 32 to 63, with
``eng_snpr_last`` on the second. Every other answer is one beat with ``eng_snpr_last`` high,
and its data is ignored. The beats of one answer are contiguous. An answer of I means the
engine no longer holds the line.

5.6 Request Errors
------------------

A request that breaks the port protocol or cannot be served is handled as below. Each case is
logged with the error code shown (section 14.7), and the log entry carries the port number as
its unit. A request that meets several cases is handled by the first of them in the table.

.. list-table::
   :header-rows: 1
   :widths: 28 38 18 16

   * - Case
     - Outcome
     - Error code
     - Credits
   * - Beat without credit
     - beat dropped, no response
     - ``NO_CREDIT``
     - none used
   * - ID in use
     - request dropped, no response
     - ``DUP_ID``
     - returned
   * - Opcode 12 to 15, or atomic operation 10 to 15
     - one-beat response, result ERROR
     - ``BAD_OPCODE``
     - returned
   * - Hash operation naming a disabled table
     - one-beat response, result ERROR
     - ``TABLE_DISABLED``
     - returned
   * - Atomic with ``eng_req_addr[2:0]`` not zero
     - one-beat response, result ERROR
     - ``MISALIGNED``
     - returned

An ERROR response is answered by the port and changes no state in the cache. Its opcode field
echoes the opcode as sent.

5.7 Engine Rules
----------------

The block relies on the engines following the rules below. A test that breaks them checks
nothing about the block.

* An engine accepts responses and snoops without waiting for any of its own requests. It
  reserves room for the response of every ID in use. It takes and answers a snoop without
  waiting for a response of the block, to itself or to another engine, because a response
  can wait for that snoop's answer.
* An engine keeps at most one coherent request (ReadShared, ReadUnique, Upgrade, WriteBack or
  Evict) outstanding per line.
* After sending a WriteBack an engine keeps the line in its write-back buffer and answers any
  snoop of the line with state M and the data until the WriteBack is acknowledged. It does not
  request the line again before the acknowledge.
* A clean line (S or E) may be dropped with Evict or silently. A line in M leaves the engine
  only by WriteBack or by an answer of M to a snoop.
* A snoop is answered with the state held when it arrived and, for M, with the data. After an
  Invalidate the engine holds I. After a Downgrade it holds S if it held S, E or M in its
  cache. A line waiting in its write-back buffer stays there.
* An engine that receives the response to an Upgrade with two data beats takes the line from
  the response, because its own copy was invalidated while the Upgrade was in flight.
* An engine keeps its S copy of a line while its Upgrade of that line is outstanding, and loses
  it only to an Invalidate. It must not drop the copy silently, because a grant without data
  relies on the copy still being held.
* An engine with a ReadShared or ReadUnique of a line outstanding answers a snoop of that line
  with the state its cache holds (I when it holds no copy). The request stays outstanding, and
  the engine installs the line granted by its response.
* An engine that needs a plain request to a bucket other than a chain's head to take effect
  after one of its own hash operations of that chain waits for the hash operation's response
  before sending the request (section 7.2). Sent earlier, the request may take effect first.

6 Coherence
===========

6.1 Directory
-------------

The cache is inclusive. Every line held by an L1 is present in the L2, and the L2 records per
line a sharer vector with one bit per engine port and a unique flag. When the unique flag is
set the single sharer may hold E or M. The host port never caches. A line the L2 evicts is
first taken back from every L1 that holds it with Invalidate (back-invalidation), and data
returned in M joins the eviction and is written to memory.

A Downgrade is sent only to a port listed with the unique flag. A port that answers a Downgrade
with S, E or M stays listed as a sharer, and the unique flag is cleared. A port that answers an
Invalidate, or answers any snoop with I, is removed from the sharer vector. A ReadShared,
ReadUnique, Upgrade, WriteBack or Evict never snoops its own port.

A line under a request's lock is never chosen as a victim. A request to a line that arrives
while the line is being evicted, from the victim choice to the end of its back-invalidation,
waits for the eviction and is then served as a miss.

6.2 Outcome of Every Request
----------------------------

The outcome of each request in each directory state is listed below. "Others" are the L1s
other than the requester. "Fetched" means the line is read from memory into a victim way
before the request goes on as in the "no holder" column. A Downgrade or Invalidate that is
answered with M writes the data into the L2 line, which becomes dirty, before the request
goes on. The "pinned" column gives the difference for a pinned line, which is never absent.

.. list-table::
   :header-rows: 1
   :widths: 12 13 13 14 16 16 16

   * - Request
     - Line absent
     - Present, no holder
     - Shared by others
     - Exclusive in another L1
     - Requester is a holder
     - Pinned
   * - ReadShared
     - fetched, E with data
     - E with data
     - S with data, requester added
     - Downgrade the owner, then S with data (E if the owner answered I)
     - E with data when it is the only holder, S with data otherwise
     - Downgrade an exclusive holder first, then S with data, never E
   * - ReadUnique
     - fetched, E with data
     - E with data
     - Invalidate others, then E with data
     - Invalidate the owner, then E with data
     - Invalidate others if any, then E with data
     - as unpinned
   * - Upgrade
     - fetched, E with data
     - E with data (requester is not a sharer)
     - Invalidate others, then E, with data only if the requester is not a sharer
     - Invalidate the owner, then E with data
     - Invalidate others if any, then E without data
     - as unpinned
   * - WriteBack
     - acknowledge, data dropped
     - acknowledge, data dropped
     - acknowledge, data dropped, requester removed
     - acknowledge, data dropped, requester removed
     - from the unique owner, data written and line dirty, otherwise data dropped. Requester
       removed, acknowledge.
     - as unpinned
   * - Evict
     - acknowledge
     - acknowledge
     - acknowledge, requester removed
     - acknowledge, requester removed
     - acknowledge, requester removed, data unchanged
     - as unpinned
   * - Probe (each bucket read)
     - fetched, read
     - read
     - read, no snoop
     - Downgrade the owner, then read
     - Downgrade the requester if it holds the line unique, then read
     - as unpinned
   * - Insert, UpsertAdd, Delete (each bucket read)
     - fetched, read and rewritten
     - read and rewritten
     - Invalidate all holders, then read and rewritten
     - Invalidate the owner, then read and rewritten
     - Invalidate all holders including the requester, then read and rewritten
     - as unpinned, stays pinned
   * - Atomic
     - fetched, performed
     - performed
     - Invalidate all holders, then performed
     - Invalidate the owner, then performed
     - Invalidate all holders including the requester, then performed
     - as unpinned, stays pinned
   * - PIN
     - fetched, then pinned (section 10.1)
     - pinned, no snoop
     - pinned, no snoop
     - pinned, no snoop
     - pinned, no snoop
     - reference added
   * - UNPIN
     - ERROR
     - ERROR
     - ERROR
     - ERROR
     - ERROR
     - reference removed, no snoop
   * - Host read
     - fetched, read
     - read
     - read, no snoop
     - Downgrade the owner, then read
     - not applicable
     - as unpinned
   * - Host write
     - full line allocated without fetch, partial line fetched and merged
     - written, line dirty
     - Invalidate all holders, then written
     - Invalidate the owner, then written
     - not applicable
     - as unpinned, stays pinned

A WriteBack or Evict of an absent line does not fetch it. A line written by a WriteBack, an
atomic, a hash update or the host is dirty in the L2 and is written to memory when it is
evicted or cleaned.

6.3 Races
---------

The block resolves the races below without help from the engine beyond section 5.7.

* **Write-back race.** Engine A holds a line in M and sends WriteBack. Before the WriteBack
  reaches the bank, a request from engine B makes the bank snoop A. A answers M with the data
  from its write-back buffer, the bank writes the data into the L2 line, and B is served. When
  A's WriteBack arrives, A is no longer the unique owner, so its data is dropped and it is
  acknowledged. The line holds A's data in both orders. When the snoop is a Downgrade, A stays
  listed as a sharer after its M answer. A later snoop before the WriteBack arrives is answered
  M again with the same data, and the WriteBack, dropped as above, removes A.
* **Upgrade from a non-sharer.** Engines A and B hold a line in S and both send Upgrade. The
  first to arrive (A) invalidates B and is granted E without data. B's Upgrade then finds B no
  longer a sharer and is served as ReadUnique: A is invalidated and B is granted E with two
  data beats.
* **Silent drop.** An engine that dropped a clean line silently is still listed as a sharer.
  A later snoop to it is answered I, and a later request from it is served as in the
  "requester is a holder" column without a snoop to its own port. A ReadShared from a port
  still listed as unique owner is therefore granted E again.
* **Snoop ahead of a read.** An engine that dropped a line silently may send ReadShared or
  ReadUnique for it while the directory still lists it. A snoop made for another request can
  reach the engine before its response. The engine answers I and keeps its request, the
  directory removes the port, and the request is then served as one from a non-holder. Such a
  snoop never takes back the grant the engine is waiting for, because a snoop is held until
  every earlier grant of its bank to the port has been delivered (section 7.3).
* **Evict against a snoop.** An Evict that meets a snoop of the same line is answered as above
  whichever arrives first. The snoop is answered I once the engine has dropped the line.

7 Ordering
==========

7.1 Acceptance Order
--------------------

Every request is stamped with the cycle in which its last beat is accepted (section 5.1). Requests accepted in the
same cycle at different ports are ordered by port index, lowest first, and the host port
comes after every engine port. A host line operation is accepted when it enters the host
port's request buffer (section 12), which can be later than the address handshake of its
burst. This global acceptance order is the reference for every rule below.

7.2 Where Requests Meet
-----------------------

The outcome wherever requests can meet on one address or resource is listed below. A hash
operation is a Probe (with or without the pin flag), Insert, UpsertAdd or Delete. Every other
engine request is a plain request here (ReadShared, ReadUnique, Upgrade, WriteBack, Evict, an
atomic, PIN and UNPIN, with or without the pin flag), and so is a host line operation. Two
requests are in flight together when each is accepted before the other's response has been
delivered.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests meeting on
     - Outcome
   * - One bank
     - requests reach the bank in acceptance order
   * - One line
     - every request to the line, from any engine or the host port, takes effect in
       acceptance order, except for bucket lines as stated below
   * - One hash chain
     - every hash operation on the chain takes effect in acceptance order, with no exception
   * - Hash operations of one port
     - take effect in the port's issue order, also on different chains and in different banks.
       A hash operation that recalls a bucket from an L1 takes effect after the recall, and
       every younger hash operation of its port takes effect after it.
   * - The head of a chain, and a hash operation of the chain
     - every request to the head's line takes effect in acceptance order against the chain's
       hash operations. A store that an L1 makes to the head while it owns it takes effect
       before every hash operation that recalls the line from that L1, also one accepted
       before the store, because the operation reads the line only after the recall. Such an
       operation, and with it the younger hash operations of its port, then takes effect after
       the store.
   * - A bucket other than the head, and a hash operation of its chain
     - a plain request to the bucket's line that is accepted after the hash operation's
       response takes effect after the hash operation. While both are in flight their order
       is free, whatever their ports (section 8.7). A store that an L1 makes to the line
       while it owns it counts here as a plain request accepted and answered in the cycle
       of the store.
   * - Overflow region of one table in one bank
     - the operations that receive buckets, those that get TABLE_FULL, and the lines they
       receive follow acceptance order with no exception (section 8.6)
   * - Different lines or different banks
     - free, unless a row above orders them
   * - Responses of one port
     - hash-operation responses are delivered in the port's issue order, other responses in any
       order (section 5.4)
   * - Snoops and responses of one port
     - a snoop from a bank to a port is sent only after every response that the bank
       committed to that port before the snoop was created has been delivered (section 7.3)
   * - Snoops of one port
     - free for different lines, at most one outstanding per line
   * - Transaction entries of one bank
     - a request that finds no free entry waits, and requests to one line keep their order
       while waiting. The order between requests to different lines is free.
   * - Victim ways of one set
     - a request that finds no way it may evict waits and is replayed in arrival order when a
       way of the set is released
   * - Pin counts, quota counts and the pin table of one bank
     - PIN, UNPIN and pin-flag requests are decided one at a time in acceptance order, so
       each sees the counts that every older one left (section 10.1)
   * - Host writes with one AXI ID
     - become visible in the order their write addresses were accepted (section 12)
   * - Host writes with different IDs, host reads
     - free, each line operation takes effect at one point in the acceptance order
   * - Host responses
     - write responses in write-address acceptance order, read bursts in read-address
       acceptance order
   * - Register writes and traffic
     - a request accepted after an APB write completes sees the new value, and requests in
       flight may see either value
   * - Maintenance sweeps and traffic
     - free, see section 13.5
   * - Prefetches
     - free, a prefetch changes no data and no coherence state seen at a port, except that
       its fill can evict a victim like any miss (section 11.4)

Hash operations are therefore linearizable. Every response and the final table equal those
of applying the requests serially in an order that keeps each port's issue order between its
hash operations, keeps acceptance order for every other pair that the table orders, and
places every request within its request-to-response interval. Acceptance order is such an
order when no L1 store is recalled by a hash operation and no plain request to a bucket other
than the head was in flight together with a hash operation of its chain. A recalled store is
placed at the cycle it was made, and the operation that recalls it, with the younger hash
operations of its port, after it.

A plain request to a bucket other than the head and a hash operation of its chain are the one
pair that such an order may place against acceptance order, and against the port's issue order
when both come from one port. The exception exists because a walk learns a chain's later
buckets only as it reads them, so ordering plain requests to those lines behind every walk
would hold every request to an overflow line of a bank behind that bank's walks. A hash
operation that meets such a request still takes effect before every younger hash operation of
its port, whatever the later bucket's request and its port. An engine that
needs its plain request ordered after its own hash operation waits for that operation's
response (section 5.7).

7.3 Snoop After Response
------------------------

A response counts as committed to its port in the cycle the directory update that grants it
is made, not when it is queued for delivery. A snoop created later by a bank to a port waits
until the engine has accepted the last beat of every response that the same bank committed to
that port before the snoop was created. Responses from other banks concern other lines and
are not waited for. Hash-operation responses grant no line and are not counted, so a snoop
never waits for one. The snoop is offered only after the cycle in which that last beat is
taken. An engine therefore never sees an Invalidate or a Downgrade before the grant that it
takes back.

7.4 Memory Ordering
-------------------

The masters keep at most one write of a line outstanding, and never issue a read of a line
while a write of that line is outstanding. A line that is written back and fetched again is
therefore read after its write response.

8 Hash Tables
=============

8.1 Descriptors
---------------

Sixteen descriptors define the tables. Their fields are listed below. They are written over
APB (section 14.3), and software must quiesce a table before it rewrites its descriptor.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Field
     - Width
     - Meaning
   * - ``ENABLE``
     - 1
     - the table may be used, and a hash operation naming a disabled table is answered ERROR
   * - ``KEY16``
     - 1
     - 0 for 8-byte keys, 1 for 16-byte keys
   * - ``CHAIN_LIMIT_M1``
     - 2
     - chain depth limit minus one, so the limit is 1 to 4 buckets including the head
   * - ``LOG2_BUCKETS``
     - 5
     - the table has 2\ :sup:`LOG2_BUCKETS` head buckets
   * - ``BASE``
     - 34
     - line address of head bucket 0
   * - ``OVF_BASE``
     - 34
     - line address of the first line of the overflow region
   * - ``OVF_LINES``
     - 34
     - size of the overflow region in lines

8.2 Bucket Index
----------------

The port computes CRC-32 exactly as zlib computes it (``zlib.crc32`` of the key bytes with
initial value zero) over the 8 or 16 key bytes in increasing address order, starting with
byte 0 (``eng_req_data[7:0]``). The head bucket's line address is

``head = (BASE + (crc & (2**LOG2_BUCKETS - 1))) mod 2**34``

and the head's bank (section 2.3) serves the whole operation. Two check values are given
below.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Key bytes (byte 0 first)
     - CRC-32
   * - 01 02 03 04 05 06 07 08
     - 0x3FCA88C5
   * - 01 02 03 ... 10 (16 bytes)
     - 0x094C80F1

8.3 Bucket Layout
-----------------

A bucket is one 64-byte line with a 16-byte header and two or three slots. Its byte layout is
listed below. Multi-byte integers are little endian.

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Bytes
     - Field
     - Contents
   * - 0 to 4
     - ``NEXT``
     - 40-bit byte address of the next bucket, zero at the end of the chain
   * - 5 to 7
     - reserved
     - ignored and kept when the bucket is rewritten
   * - 8 to 11
     - ``VERSION``
     - 32-bit version
   * - 12 to 15
     - ``OCCUPANCY``
     - bit ``i`` set when slot ``i`` holds a key, higher bits ignored and kept
   * - 16 to 63
     - slots
     - three 16-byte slots or two 24-byte slots, as below

The slots of the two key widths are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 14 22 22 22

   * - Key width
     - Slots
     - Slot ``i`` starts at byte
     - Key bytes in the slot
     - Payload bytes in the slot
   * - 8 bytes
     - 3
     - 16 + 16i
     - 0 to 7
     - 8 to 15
   * - 16 bytes
     - 2
     - 16 + 24i
     - 0 to 15
     - 16 to 23

A key matches a slot when the slot's occupancy bit is set and its key bytes equal the
request's key bytes. When host writes leave two occupied slots of a bucket with the same key,
the lower slot matches. ``NEXT`` holds a line's byte address, so its bits 5 to 0 are zero.

8.4 Chain Walk
--------------

An operation reads the head bucket and compares every occupied slot with the key in one
pass. While the key is not found and ``NEXT`` is not zero, it follows ``NEXT`` to the next
bucket. It reads at most the chain depth limit of buckets, counting the head, and never reads
a bucket beyond the limit. Every bucket of a chain is in the head's bank.

Chains are walked by these rules whatever host writes have made of them. A chain whose
``NEXT`` pointers form a loop is read up to the depth limit, two chains may share a bucket, and
a line that a host write has linked before the bump pointer reached it is still written whole
when an allocation takes it (section 8.6). Only the order rules of section 7.2 for one line
then hold between the chains.

``NEXT`` is corrupt when its bits 5 to 0 are not zero, when its line is outside
``[OVF_BASE, OVF_BASE + OVF_LINES)`` or when its line is not in the head's bank. An operation
that meets a corrupt ``NEXT`` it would follow returns POISON, changes nothing and logs
``CORRUPT_CHAIN``. An operation that reads a bucket with an uncorrectable error in any of its
eight 64-bit words returns POISON, changes nothing and logs ``DATA_UNCORR``. POISON is never
replaced by MISS.

8.5 Operations and Results
--------------------------

The outcomes of the four operations are listed below. ``payload`` and ``version`` are the
response fields of section 5.4. A version is the bucket's ``VERSION`` after the operation.

.. list-table::
   :header-rows: 1
   :widths: 14 22 36 28

   * - Operation
     - Result
     - Table change
     - Payload, version
   * - Probe
     - HIT
     - none
     - stored payload, version of the bucket holding the key
   * -
     - MISS, POISON
     - none
     - zero, zero
   * - Insert
     - INSERTED
     - key and value written into the first free slot, or into a new overflow bucket
     - value, version of the bucket written
   * -
     - EXISTS
     - none
     - stored payload, version of the bucket holding the key
   * -
     - CHAIN_LIMIT, TABLE_FULL, POISON
     - none
     - zero, zero
   * - UpsertAdd
     - HIT
     - payload becomes ``payload + delta`` modulo 2\ :sup:`64`
     - new payload, version of the bucket holding the key
   * -
     - INSERTED
     - key and delta written as for Insert
     - delta, version of the bucket written
   * -
     - CHAIN_LIMIT, TABLE_FULL, POISON
     - none
     - zero, zero
   * - Delete
     - HIT
     - occupancy bit of the slot cleared, key and payload bytes kept
     - old payload, version of the bucket
   * -
     - MISS, POISON
     - none
     - zero, zero

Insert and UpsertAdd walk the whole chain up to the limit before they write. A key that is
not found is written into the first free slot in walk order (head first, lowest slot first).
When every slot of the chain is occupied, a new overflow bucket is taken (section 8.6) if the
chain is shorter than its limit. When the chain already has its limit of buckets, the result
is CHAIN_LIMIT and the overflow region is not touched.

Every bucket that an operation writes has its ``VERSION`` incremented by one, modulo
2\ :sup:`32`. A tail bucket whose ``NEXT`` is linked to a new overflow bucket is written, so
its version is incremented as well. A new overflow bucket is written whole, with ``NEXT``
zero, ``VERSION`` 1, only the new slot's occupancy bit set and every other byte zero. It is
written before the tail's ``NEXT`` is linked to it. The memory contents of an overflow line
before its allocation are never read.

Probe with the pin flag pins the bucket that holds the key on HIT (section 10.1). The update
of each bucket is atomic, and L1 copies are handled as in section 6.2.

8.6 Overflow Allocation
-----------------------

Each bank keeps a bump pointer per table, a line address. It starts at the lowest line at or
above ``OVF_BASE`` that is in the bank. An allocation takes the pointer's line when it is below
``OVF_BASE + OVF_LINES`` and advances the pointer by ``NUM_BANKS``. Otherwise the operation
returns TABLE_FULL and the pointer is unchanged. A chain therefore never leaves its bank, and
the buckets of a bank's part of the region are used in increasing address order.

The sum ``OVF_BASE + OVF_LINES`` is formed without wrapping. A region whose end passes the top of
the line address space therefore ends at line 2\ :sup:`34` - 1 and never continues at line 0,
which would lie outside ``[OVF_BASE, OVF_BASE + OVF_LINES)`` and be a corrupt ``NEXT``
(section 8.4). The pointer is a 34-bit line address, so taking the bank's last line below the
top wraps it to line ``b``. It then counts as past the region, and every later allocation of
that table in that bank returns TABLE_FULL until the pointer is reset or written.

Only a write of a table's overflow base or size (``OVF_BASE_LO``, ``OVF_BASE_HI``,
``OVF_LINES_LO`` or ``OVF_LINES_HI``) resets that table's pointers in every bank to their
starting lines. Other descriptor writes leave them. Every pointer can be read and written over
APB (section 14.8), so software can save them and restore them after a reset. Deleted slots are
reused by later inserts into the same chain, but overflow buckets are never freed.

Which operations receive a line, and which line each receives, follow acceptance order with
no exception. While a table's free overflow lines in a bank do not exceed its unfinished
Insert and UpsertAdd operations in that bank, each new such operation is held before it takes
a transaction entry until every older one has finished. The operations that receive the last
lines, and those that get TABLE_FULL, are therefore exactly those of the serial execution in
acceptance order.

An Insert or UpsertAdd that needs a new line waits until every older Insert and UpsertAdd of its
table in the bank has taken its line, got TABLE_FULL or been answered. The bank keeps one such
order for all its tables, which can lengthen a wait but changes no outcome. That order is
acceptance order, because while an Insert or UpsertAdd of a bank is held, every later one of the
bank is held behind it, whatever its table. An older insert whose head must first be fetched
therefore takes the lower line even when a younger one on a resident chain finds its full tail
first, and the final table is that of the serial execution in acceptance order. At most
``NUM_MSHRS`` - 1 Insert and UpsertAdd operations of a bank are counted at once, and a further
one is held as above until an older one has taken its line or been answered.

8.7 Waiting Requests and Pinning Probes
---------------------------------------

Two further rules keep hash operations ordered and free of deadlock.

A hash walk that reaches a bucket other than its head, on which an older request is parked
for lack of a transaction entry or a write-back slot, does not wait for an entry to free. The
walk's own HASH entry performs the bucket's fill or recall first. A parked Probe of the chain
then reads the bucket before the walk continues, whatever the Probe waits for, so hash
operations on the chain keep acceptance order. Any other parked request takes effect after the walk has passed the bucket,
as section 7.2 allows. Hash updates and parked misses therefore never deadlock over
transaction entries, and every entry can hold a walk.

A Probe with the pin flag takes a transaction entry like an update. It locks each bucket it
reads from the decision stage until the compare rejects the bucket or the pin's state write is
done. Requests to that bucket wait behind it, and a pin never lands on a way that is being
evicted.

9 Atomics
=========

An Atomic reads the 64-bit little-endian word at ``eng_req_addr`` (``eng_req_addr[2:0]`` zero),
applies the operation of section 4.2 and writes the result, atomically with respect to every
other request. Every L1 copy of the line is invalidated first (section 6.2), and a line fetched
for an atomic is not granted to any L1. The response has result OK and the old value.

When the word has an uncorrectable error the result is POISON, the word is not written and the
old value field is zero. The other seven words of the line are not read or changed by the
atomic.

10 Pinning and Partitions
=========================

10.1 Pins
---------

A pinned line never leaves the cache until its last reference is removed. Each bank has a pin
table of 256 entries with 16-bit reference counts, one entry per pinned line, and counts per
engine the references that the engine holds in that bank. Every PIN and UNPIN is charged to
the engine that sends it.

PIN fetches a missing line, then adds one reference. A ReadShared, ReadUnique or Probe with the
pin flag adds one reference to the line it completes on (for a Probe, the bucket holding the
key on HIT) and reports the outcome in ``eng_rsp_pin_status`` beside its own result. A Probe
that does not hit pins nothing and reports NONE. A ReadShared with the pin flag that pins the
line is granted S.

Each bank decides its pin requests (PIN, UNPIN, and a ReadShared, ReadUnique or Probe with
the pin flag) one at a time in acceptance order. A pin request is not started until every
older pin request of its bank has been decided, which for a Probe with the pin flag means that
its walk has ended. A PIN that misses therefore holds back the later pin requests of its bank
until its fill is done, and a flagged Probe holds them back while it walks. A request that is
not a pin request waits only behind a held-back pin request to its own line. While a bank has
a pin request that has started and is not yet decided, a new Insert, UpsertAdd or Delete of
that bank starts only when two transaction entries are free, so the oldest pin request always
finds one.

A Probe without the pin flag is the exception. It reads a bucket without waiting for a
held-back pin request to the bucket's line, or for a request behind one that changes no data
(ReadShared, ReadUnique, Upgrade, Evict, Probe, a pin request or a host read). None of these
changes the bucket when it takes effect, so the Probe's answer equals that of acceptance
order. A bucket held Modified by an engine is still recalled before the Probe reads it. The
Probe does wait behind any other request to the line (a WriteBack, an atomic, a host write, a
hash update, a scrub or a sweep step).

A WriteBack, an atomic or a host write does not wait for a held-back PIN or UNPIN to its line
either, because neither outcome depends on the other. It still waits for a held-back
ReadShared or ReadUnique with the pin flag, whose data it must not change, and for every
request parked behind a held-back pin request.

A pin is refused in each of the cases below. A refused PIN returns PIN_REFUSED with status
REFUSED. A refused pin flag leaves the request's own result unchanged and reports REFUSED.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cause
     - Condition
   * - Set limit
     - the line is not pinned and its set already holds ``NUM_WAYS`` - 2 pinned lines, because
       every set keeps at least two unpinned ways
   * - Quota
     - the engine's count in the bank is at or above its quota (section 14.5), which also
       refuses every pin after a quota is lowered below the count
   * - Pin table full
     - the line is not pinned and the bank's 256 entries are in use
   * - Count saturated
     - the line's count is 65535

A successful PIN returns OK with status PINNED. It adds one to the line's count and one to the
engine's count in the bank. A refused PIN of a missing line may leave the line cached.

A tag parity error on the way of a pinned line, or an uncorrectable error in its state entry,
unpins the line and loses its references (section 13.2). The line can then be evicted, and an
UNPIN of it answers ERROR with ``UNPIN_UNPINNED``. The table entry and every engine reference
counted for the line stay in use until reset, so they still count against the pin table and
against each engine's quota.

UNPIN removes one reference. It returns OK when the line is pinned and the engine's count in
the bank is not zero, subtracts one from both counts, and unpins the line when its count
reaches zero. The errors are listed below. Either one changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 46 18 36

   * - Case
     - Result
     - Error code
   * - the line is not pinned or not present
     - ERROR
     - ``UNPIN_UNPINNED``
   * - the line is pinned and the engine's count in the bank is zero
     - ERROR
     - ``QUOTA_UNDERFLOW``

Both errors are logged by the line's bank (unit 24 plus the bank number) with the line's byte
address, and the info field holds the port number of the sending engine.

10.2 Way-Partition Classes
--------------------------

Each requester (every engine, the host port and the prefetcher) belongs to one of four classes,
and each class has a way mask (section 14.4). A miss chooses its victim by pseudo-LRU among the
ways that are unpinned, not in use by another transaction and inside the requester's class mask.
When no way qualifies, the choice widens to every unpinned way not in use, and the event is
counted as ``PART_WIDENED``. When no way is free at all, the request waits for a way of the set
(section 7.2). The pseudo-LRU choice itself is not specified, and tests must not rely on which
line is evicted.

11 Memory Masters
=================

11.1 Interleave and Bursts
--------------------------

A line is served by master ``line[BANK_BITS]`` (section 2.3). A fill is one read burst of two
32-byte beats (ARLEN 1, ARSIZE 5, INCR) at the line's 64-byte aligned address, beat 0 holding
bytes 0 to 31. A write-back is one write burst of two beats (AWLEN 1, AWSIZE 5, INCR) with every
strobe set. Write data follows the order of the write addresses. A fill is issued when its
transaction entry is allocated, in parallel with the eviction of its victim. Demand reads are
issued before prefetch reads.

11.2 Transaction IDs
--------------------

Read and write IDs are formed as listed below, so an ID is never used by two outstanding
transactions and read data may return in any order and interleaved between IDs.

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - ID
     - Bits
     - Contents
   * - ARID
     - ``{1'b0, bank[2:0], entry[3:0]}``
     - bank number and transaction entry of the fill
   * - AWID
     - ``{2'b00, bank[2:0], wb[2:0]}``
     - bank number and write-back buffer entry

11.3 Poison and Errors
----------------------

``WUSER`` is high on a write beat that contains a poisoned 64-bit word, and the data of that word
has no meaning. A read whose RRESP is not OKAY on any beat fills the line with every word
poisoned and logs ``MEM_READ``. A write whose BRESP is not OKAY logs ``MEM_WRITE`` and is not
retried. Both are logged with unit 17.

11.4 Prefetcher
---------------

The prefetcher detects scans in the demand reads, which are the line reads the banks send for
misses. It keeps eight streams. A demand read that falls within reach of no stream opens a new
stream in place of the least recently used one. A second read at most three lines away confirms
the stream as ascending or descending. A confirmed stream takes demand reads from 8 lines behind
to 24 lines ahead of its last read, counted in its direction, and a read ahead of the last one
becomes the new last read. When several banks send demand reads in the same cycle, some of them
may not be seen by the prefetcher.

A confirmed stream prefetches the lines that follow its last read, in its direction, up to
``PF_CTRL.DISTANCE`` lines ahead, and never prefetches a line twice while the stream lives.
Each prefetch goes to the bank that owns the line through a queue of two lines per bank. It is
dropped, with no effect at any port, in each of the cases below.

- The bank's queue is full.
- The line is in the cache, is held by a transaction or has a request waiting on it.
- The write-back buffer of the bank holds the line.
- Fewer than four transaction entries of the bank are free.
- No way of the set may be evicted, or the victim is dirty and the write-back buffer is full.

Otherwise the bank fetches the line as it would for a miss. The victim is chosen in the class of
the prefetcher (section 10.2) and is evicted as for any miss, with back-invalidation of its L1
copies and a write-back when dirty. The line is installed with no L1 copy. Its read is issued
after every demand read waiting for the same master (section 11.1). A demand request that
arrives for the line before the fill completes waits for it and raises the read to demand
priority. A prefetch read that fails installs the line poisoned and logs ``MEM_READ``
(section 11.3).

Nothing is prefetched while ``PF_CTRL.ENABLE`` is clear or ``PF_CTRL.DISTANCE`` is zero.
Clearing ``ENABLE`` forgets every stream and drops the queued prefetches, but a prefetch that a
bank has already taken can still be performed. A new ``DISTANCE`` applies from the next prefetch
of each stream.

12 Host Port
============

The host slave gives the host I/O-coherent access to card memory through the cache. It never
caches a line outside the L2. It accepts INCR and WRAP bursts of any length and size permitted by
AXI4, with write strobes, and splits each burst into line operations. Each line operation is a
requester of the cache with the host port's class and takes effect as in section 6.2.

A read snoops a unique L1 owner with Downgrade, allocates on a miss and returns the line's
current data. A line operation whose strobes cover all 64 bytes of the line allocates without a
fetch and invalidates every L1 copy. A partial line operation fetches the line, recalls L1 copies
and merges the strobed bytes under the line lock. Writes to pinned lines are allowed and leave
them pinned.

The line operations of a write burst are issued only when every earlier write burst with the
same AWID has completed, so writes with one ID become visible in order. A write response is sent
after every line operation of its burst has taken effect. Write responses are returned in the
order of write-address acceptance, and read bursts in the order of read-address acceptance, with
no interleaving of read data.

A FIXED burst is answered SLVERR on its write response or on every read beat, with read data
zero. Its write data is taken and discarded, and it is logged as ``IO_FIXED_BURST`` (unit 16).
A read beat whose bytes include a poisoned 64-bit word is answered SLVERR. A write that covers
a whole poisoned word clears that word's poison. A poisoned word that a write covers in part
stays poisoned, and the write response is still OKAY.

13 RAS and Maintenance
======================

13.1 Data Protection
--------------------

Every 64 data bits in the data array carry eight SECDED check bits. A single-bit error is
corrected on read, logged as ``DATA_CORRECTED``, and the line is queued for scrubbing in a
four-entry queue per bank. Every read of the data array queues its line this way, whether it
serves an engine, a hash operation, an atomic, the host port or an eviction. A line already in
the queue is not queued again. A line that finds the queue full is not queued, and the event is
still logged. The error then stays in the array until the line is written or its next read
queues it.

The scrub reads the queued line and writes it back with every word corrected, without waiting
for another access. It holds the line lock from its read to its write, so requests to the line
take effect before or after it. A line that is no longer valid in the way it was read from is
dropped from the queue unscrubbed, because it has been evicted or written since. A scrub that
finds the line locked tries again later. The read of a scrub is not logged. A poisoned word in a
scrubbed line is written back poisoned.

A read raises one event per 32-byte beat read that holds an error, ``DATA_UNCORR`` when a word
of the beat is uncorrectable and ``DATA_CORRECTED`` otherwise. A hash operation's read of a
bucket raises one event for the whole bucket, and an atomic raises one only for an error in its
own word.

An uncorrectable error is logged as ``DATA_UNCORR`` and the word is poisoned. Poison is stored as
a reserved check pattern that always decodes as uncorrectable, so it stays in the array until the
word is overwritten whole, and every later read of it is logged as ``DATA_UNCORR`` again. Poison
reaches every reader as listed below.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Reader
     - Outcome
   * - Engine data response
     - the word's bit of ``eng_rsp_poison`` set
   * - Hash operation
     - POISON (section 8.4)
   * - Atomic
     - POISON (section 9)
   * - Host read
     - SLVERR on the beat (section 12)
   * - Eviction or clean
     - written to memory with ``WUSER`` high on the beat (section 11.3)

Data taken from an engine (a WriteBack from the owner or an M snoop answer), a full-line host
write and a memory fill without error replace the line's words and clear their poison.

13.2 Tag and State Protection
-----------------------------

Tag entries carry parity. A tag error invalidates the way. It is logged as ``TAG_UNCORR`` when
the line's state shows a sharer, an owner, dirty data or a pin, or cannot be decoded, and as
``TAG_PARITY`` otherwise. The event is raised by the request whose lookup finds the error and
carries that request's line address, because the address of the damaged line is lost. For the
same reason the L1 copies of that line are not recalled, and its dirty data is lost. A later
WriteBack or Evict of it meets an absent line (section 6.2), and a read of it fetches memory. A
``TAG_UNCORR`` event therefore means that coherence of one unknown line of the bank is lost.

State entries (sharers, unique, dirty, pinned and pin index) carry SECDED. A single-bit error is
corrected, logged once as ``STATE_CORRECTED`` and stored corrected by the lookup that finds it.
A lookup that also finds a tag error or an uncorrectable entry in the set logs only that event. An uncorrectable state error is logged as ``STATE_UNCORR``, the line is recalled
from every engine port with Invalidate and treated as dirty before any request to it is served.
The recalled line is no longer pinned. Every request that looks up the set before the line is
recalled logs the event again.

Neither error can be repaired on a pinned line, because the pin index is lost with the tag or
the state entry. The line is left unpinned, with the consequences given in section 10.1, and the
event is logged as uncorrectable (``TAG_UNCORR`` or ``STATE_UNCORR``).

13.3 Error Injection
--------------------

Tests reach the error paths through ``RAS_INJECT`` (section 14.6), which corrupts the next write
of one array in one bank, and through error responses on the memory masters. The bank flips bits
of the stored code as listed below, so the write itself and requests already past it see the
intended value, and the next read of the array finds the error.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Target
     - Next write
     - Bits flipped
   * - Data
     - any write of one 32-byte half of a line, the first half for a line write
     - bit 0 of the lowest 64-bit word of that half, and bit 1 with ``DOUBLE``
   * - Tag
     - the fill of a line or the invalidation of a way, which rewrites the tags of its set
     - the lowest tag bit of one other valid line of the set, the one in the lowest way, or of
       the line written when the set holds no other valid line
   * - State
     - a change of one line's entry, such as a new sharer, a grant, a release or a fill
     - the pinned bit of that entry, and its unique bit with ``DOUBLE``

When the tag flip lands in the line being filled, the request that caused the fill finds the
error as it is served. The entry's state still shows no holder then, so ``TAG_PARITY`` is
logged, the way is invalidated and the line is fetched again. A tag error on a held line is
reached by filling the line first and then arming the injection before the fill of another line
of the same set.

The bank reports the corrupted write to the register unit, which clears ``ARM`` a few cycles
later. Exactly one write is corrupted for each write that sets ``ARM``. A write of
``RAS_INJECT`` replaces the setting, also while ``ARM`` is set. Target 3 and a bank number of a bank that the build
does not have corrupt nothing, and ``ARM`` stays set.

13.4 Sweeps
-----------

Three maintenance operations run by address range or by table. The range is
``[MAINT_START, MAINT_END)`` in 64-byte lines, and it is empty when ``MAINT_END`` is not above
``MAINT_START``. A table's scope is its head buckets and its overflow region. The head buckets
are the 2\ :sup:`LOG2_BUCKETS` lines from ``BASE`` taken modulo 2\ :sup:`34` (section 8.2), so
an array that passes the top of the line address space continues at line 0. The overflow region
is ``[OVF_BASE, OVF_BASE + OVF_LINES)`` with the sum formed without wrapping (section 8.6), so a
region that passes the top ends at line 2\ :sup:`34` - 1. The operations are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Operation
     - Effect on every line in scope
   * - Clean
     - M data is recalled with Downgrade, dirty lines are written to memory, and the line stays
       valid and clean
   * - Invalidate
     - every L1 copy is invalidated and the line is dropped, dirty data included
   * - Clean-invalidate
     - every L1 copy is invalidated, dirty data is written to memory and the line is dropped

A pinned line is never dropped. Invalidate and clean-invalidate invalidate its L1 copies, and
clean and clean-invalidate clean it. Every pinned line met is counted in
``MAINT_PINNED_COUNT`` and as ``PINNED_IN_SWEEP``, and the first one's address is kept in
``MAINT_PINNED_ADDR``. Pinned lines met in one cycle by different banks are counted together,
and the line met by the lowest bank is the first. A start with ``OP`` 0 touches no line and
completes like the other operations.

13.5 Sweep Completion
---------------------

A sweep also checks the transaction entries and write-back buffers for lines in scope. It sets
``MAINT_STATUS.DONE`` only after the write responses of those lines have returned and the fills
in flight for them have been handled. When DONE is set after a clean or clean-invalidate, memory
holds every write to a line in scope that took effect before the sweep started. Requests to lines
in scope during a sweep are served normally, and whether they meet the line before or after the
sweep passes it is free.

14 Registers
============

14.1 Access Rules
-----------------

Registers are 32 bits wide at 4-byte aligned addresses. The access types used below are listed
in the next table.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Type
     - Meaning
   * - RO
     - read only, writes ignored
   * - RW
     - read and write
   * - W1C
     - read, and a write of 1 clears the bit
   * - W1S
     - a write of 1 starts an action, reads zero
   * - WC
     - read, and a write of any value clears the register to zero
   * - WO
     - a write of any value performs an action, reads zero

A transfer completes in its first access cycle (no wait states) once the internal reset has
ended, and ``apb_pready`` is low while it is in reset. A transfer is answered with
``apb_pslverr`` high, reads zero and writes nothing when its address is not in the map, when
``apb_paddr[1:0]`` is not zero, when a write's ``apb_pstrb`` is not 4'b1111, or when its offset
names a port, bank or class that the build does not have. Reserved bits read zero and ignore
writes. ``apb_pprot`` is ignored.

Registers that hold the 40-bit byte address of a line are split in two. The ``_LO`` register
holds address bits 31 to 6 in its bits 31 to 6, and its bits 5 to 0 read zero. The ``_HI``
register holds address bits 39 to 32 in its bits 7 to 0. The error log is the one exception,
because it keeps all 40 address bits (section 14.7).

14.2 Register Map
-----------------

The register map is listed below. ``t`` is a table (0 to 15), ``c`` a class (0 to 3), ``p`` an
engine port, ``b`` a bank and ``n`` an error code (1 to 19). Offsets are in hexadecimal.

.. list-table::
   :header-rows: 1
   :widths: 22 26 10 16 26

   * - Offset
     - Register
     - Type
     - Reset
     - Section
   * - 0x0000
     - ``ID``
     - RO
     - 0x49564C32
     - 14.3
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
     - 14.3
   * - 0x0008
     - ``BUILD0``
     - RO
     - build
     - 14.3
   * - 0x000C
     - ``BUILD1``
     - RO
     - build
     - 14.3
   * - 0x0010
     - ``STATUS``
     - RO
     - 0
     - 14.3
   * - 0x0100 + 0x20 t
     - ``DESC_CTRL(t)``
     - RW
     - 0
     - 14.3
   * - 0x0104 + 0x20 t
     - ``BASE_LO(t)``
     - RW
     - 0
     - 14.3
   * - 0x0108 + 0x20 t
     - ``BASE_HI(t)``
     - RW
     - 0
     - 14.3
   * - 0x010C + 0x20 t
     - ``OVF_BASE_LO(t)``
     - RW
     - 0
     - 14.3
   * - 0x0110 + 0x20 t
     - ``OVF_BASE_HI(t)``
     - RW
     - 0
     - 14.3
   * - 0x0114 + 0x20 t
     - ``OVF_LINES_LO(t)``
     - RW
     - 0
     - 14.3
   * - 0x0118 + 0x20 t
     - ``OVF_LINES_HI(t)``
     - RW
     - 0
     - 14.3
   * - 0x0300 + 4 c
     - ``PART_MASK(c)``
     - RW
     - all ways
     - 14.4
   * - 0x0310
     - ``REQ_CLASS0``
     - RW
     - 0
     - 14.4
   * - 0x0314
     - ``REQ_CLASS1``
     - RW
     - 0
     - 14.4
   * - 0x0340 + 4 p
     - ``QUOTA(p)``
     - RW
     - 0
     - 14.5
   * - 0x0380
     - ``PF_CTRL``
     - RW
     - 0
     - 14.5
   * - 0x0400
     - ``MAINT_CTRL``
     - RW
     - 0
     - 14.6
   * - 0x0404
     - ``MAINT_STATUS``
     - RO, W1C
     - 0
     - 14.6
   * - 0x0408
     - ``MAINT_START_LO``
     - RW
     - 0
     - 14.6
   * - 0x040C
     - ``MAINT_START_HI``
     - RW
     - 0
     - 14.6
   * - 0x0410
     - ``MAINT_END_LO``
     - RW
     - 0
     - 14.6
   * - 0x0414
     - ``MAINT_END_HI``
     - RW
     - 0
     - 14.6
   * - 0x0418
     - ``MAINT_PINNED_COUNT``
     - RO
     - 0
     - 14.6
   * - 0x041C
     - ``MAINT_PINNED_ADDR_LO``
     - RO
     - 0
     - 14.6
   * - 0x0420
     - ``MAINT_PINNED_ADDR_HI``
     - RO
     - 0
     - 14.6
   * - 0x0430
     - ``RAS_INJECT``
     - RW
     - 0
     - 14.6
   * - 0x0500 + 4 n
     - ``ERR_COUNT(n)``
     - WC
     - 0
     - 14.7
   * - 0x0600
     - ``ERR_LOG_STATUS``
     - RO
     - 0
     - 14.7
   * - 0x0604
     - ``ERR_LOG_OVERFLOW``
     - WC
     - 0
     - 14.7
   * - 0x0608
     - ``ERR_LOG_CODE``
     - RO
     - 0
     - 14.7
   * - 0x060C
     - ``ERR_LOG_INFO``
     - RO
     - 0
     - 14.7
   * - 0x0610
     - ``ERR_LOG_ADDR_LO``
     - RO
     - 0
     - 14.7
   * - 0x0614
     - ``ERR_LOG_ADDR_HI``
     - RO
     - 0
     - 14.7
   * - 0x0618
     - ``ERR_LOG_POP``
     - WO
     - 0
     - 14.7
   * - 0x0700
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 14.9
   * - 0x0704
     - ``IRQ_ENABLE``
     - RW
     - 0
     - 14.9
   * - 0x1000 + 0x100 b + 0x10 t
     - ``BUMP_LO(b, t)``
     - RW
     - 0x40 b
     - 14.8
   * - 0x1004 + 0x100 b + 0x10 t
     - ``BUMP_HI(b, t)``
     - RW
     - 0
     - 14.8

14.3 Identification, Build and Descriptors
------------------------------------------

The fields of the identification, build, status and descriptor registers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 12 20 44

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``ID``
     - 31:0
     - ``ID``
     - 0x49564C32 ("IVL2")
   * - ``VERSION``
     - 31:16
     - ``MAJOR``
     - 1
   * -
     - 15:0
     - ``MINOR``
     - 0
   * - ``BUILD0``
     - 4:0
     - ``PORTS``
     - ``NUM_PORTS``
   * -
     - 11:8
     - ``BANKS``
     - ``NUM_BANKS``
   * -
     - 20:16
     - ``WAYS``
     - ``NUM_WAYS``
   * -
     - 28:24
     - ``MSHRS``
     - ``NUM_MSHRS`` (0x10100810 in the default build)
   * - ``BUILD1``
     - 8:0
     - ``SETS``
     - ``NUM_SETS``
   * -
     - 19:16
     - ``CREDITS``
     - ``REQ_CREDITS``
   * -
     - 28:24
     - ``TABLES``
     - 16 (0x10040100 in the default build)
   * - ``STATUS``
     - 0
     - ``READY``
     - 1 once initialization has ended (section 15)
   * - ``DESC_CTRL(t)``
     - 0
     - ``ENABLE``
     - section 8.1
   * -
     - 1
     - ``KEY16``
     - section 8.1
   * -
     - 5:4
     - ``CHAIN_LIMIT_M1``
     - section 8.1
   * -
     - 12:8
     - ``LOG2_BUCKETS``
     - section 8.1
   * - ``BASE_LO(t)``, ``BASE_HI(t)``
     - 31:6, 7:0
     - ``BASE``
     - byte address of head bucket 0
   * - ``OVF_BASE_LO(t)``, ``OVF_BASE_HI(t)``
     - 31:6, 7:0
     - ``OVF_BASE``
     - byte address of the overflow region, and a write resets the table's bump pointers
   * - ``OVF_LINES_LO(t)``
     - 31:0
     - ``OVF_LINES[31:0]``
     - overflow region size in lines, and a write resets the table's bump pointers
   * - ``OVF_LINES_HI(t)``
     - 1:0
     - ``OVF_LINES[33:32]``
     - as above

14.4 Partitions and Classes
---------------------------

The partition and class registers are listed below. Every class defaults to 0, and every mask to
all ``NUM_WAYS`` ways.

.. list-table::
   :header-rows: 1
   :widths: 24 12 20 44

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``PART_MASK(c)``
     - ``NUM_WAYS``-1:0
     - ``WAYS``
     - bit ``w`` set when class ``c`` may evict way ``w``
   * - ``REQ_CLASS0``
     - 2p+1:2p
     - ``ENGINE(p)``
     - class of engine port ``p``
   * - ``REQ_CLASS1``
     - 1:0
     - ``HOST``
     - class of the host port
   * -
     - 3:2
     - ``PREFETCH``
     - class of the prefetcher

14.5 Quotas and Prefetch
------------------------

The quota and prefetch registers are listed below. A quota of zero, the reset value, refuses
every pin of that engine.

.. list-table::
   :header-rows: 1
   :widths: 24 12 20 44

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``QUOTA(p)``
     - 15:0
     - ``LIMIT``
     - references engine ``p`` may hold in each bank
   * - ``PF_CTRL``
     - 0
     - ``ENABLE``
     - prefetcher on
   * -
     - 7:4
     - ``DISTANCE``
     - lines ahead of a confirmed stream, 0 issues no prefetch

14.6 Maintenance and Injection
------------------------------

The maintenance and error-injection registers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 12 20 44

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``MAINT_CTRL``
     - 0
     - ``START``
     - W1S, starts the operation, ignored while ``BUSY``
   * -
     - 5:4
     - ``OP``
     - 1 clean, 2 invalidate, 3 clean-invalidate, 0 none
   * -
     - 8
     - ``BY_TABLE``
     - 1 for the scope of table ``TABLE``, 0 for the address range
   * -
     - 15:12
     - ``TABLE``
     - table number
   * - ``MAINT_STATUS``
     - 0
     - ``BUSY``
     - RO, an operation is running
   * -
     - 1
     - ``DONE``
     - W1C, set when an operation completes (section 13.5)
   * - ``MAINT_START_LO``, ``_HI``
     - 31:6, 7:0
     - ``START``
     - first byte address of the range
   * - ``MAINT_END_LO``, ``_HI``
     - 31:6, 7:0
     - ``END``
     - byte address after the range
   * - ``MAINT_PINNED_COUNT``
     - 31:0
     - ``COUNT``
     - pinned lines met, cleared by ``START``
   * - ``MAINT_PINNED_ADDR_LO``, ``_HI``
     - 31:6, 7:0
     - ``ADDR``
     - address of the first pinned line met
   * - ``MAINT_PINNED_ADDR_HI``
     - 31
     - ``VALID``
     - ``ADDR`` holds an address, cleared by ``START``
   * - ``RAS_INJECT``
     - 0
     - ``ARM``
     - the next write of ``TARGET`` in bank ``BANK`` is corrupted (section 13.3), cleared when
       done
   * -
     - 5:4
     - ``TARGET``
     - 0 data array, 1 tag, 2 state
   * -
     - 8
     - ``DOUBLE``
     - flip two bits (uncorrectable) instead of one, ignored for the tag, where one bit flips
   * -
     - 14:12
     - ``BANK``
     - bank number

14.7 Error Counters and Log
---------------------------

Every error event is counted in ``ERR_COUNT(n)`` of its code, a 32-bit counter that saturates.
Every event except ``PART_WIDENED`` and ``PINNED_IN_SWEEP`` is also written to a 16-entry log and
sets an interrupt status bit. An event that finds the log full is not logged and increments
``ERR_LOG_OVERFLOW`` (32 bits, saturating) and sets ``IRQ_STATUS.LOG_OVERFLOW``. Events raised in
one cycle are logged in increasing unit number. A bank or the memory masters pass on one event per
cycle, so events that one of them raises faster may also be left out of the log before it is
full. Each such event is still counted in ``ERR_COUNT(n)`` and sets its status bit, and when its
code is logged it counts in ``ERR_LOG_OVERFLOW`` and sets ``IRQ_STATUS.LOG_OVERFLOW``. An event of
a logged code is therefore either entered in the log or counted in ``ERR_LOG_OVERFLOW``. The error
codes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 8 24 18 50

   * - Code
     - Name
     - Status bit
     - Event
   * - 1
     - ``DUP_ID``
     - ``PROTOCOL``
     - request with an ID in use (section 5.2)
   * - 2
     - ``NO_CREDIT``
     - ``PROTOCOL``
     - beat without credit (section 5.1)
   * - 3
     - ``BAD_OPCODE``
     - ``PROTOCOL``
     - unknown opcode or atomic operation
   * - 4
     - ``TABLE_DISABLED``
     - ``PROTOCOL``
     - hash operation on a disabled table
   * - 5
     - ``MISALIGNED``
     - ``PROTOCOL``
     - misaligned atomic
   * - 6
     - ``MEM_READ``
     - ``MEMORY``
     - memory read error response
   * - 7
     - ``MEM_WRITE``
     - ``MEMORY``
     - memory write error response
   * - 8
     - ``DATA_CORRECTED``
     - ``CORRECTED``
     - single-bit data error corrected
   * - 9
     - ``DATA_UNCORR``
     - ``UNCORRECTED``
     - uncorrectable data error
   * - 10
     - ``TAG_PARITY``
     - ``CORRECTED``
     - tag parity error on a line with no holder, pin or dirty data
   * - 11
     - ``TAG_UNCORR``
     - ``UNCORRECTED``
     - tag parity error on a line that was held, pinned or dirty
   * - 12
     - ``STATE_CORRECTED``
     - ``CORRECTED``
     - single-bit state error corrected
   * - 13
     - ``STATE_UNCORR``
     - ``UNCORRECTED``
     - uncorrectable state error
   * - 14
     - ``UNPIN_UNPINNED``
     - ``PROTOCOL``
     - UNPIN of a line that is not pinned
   * - 15
     - ``QUOTA_UNDERFLOW``
     - ``PROTOCOL``
     - UNPIN from an engine whose count is zero
   * - 16
     - ``CORRUPT_CHAIN``
     - ``TABLE``
     - corrupt ``NEXT`` pointer
   * - 17
     - ``IO_FIXED_BURST``
     - ``HOST``
     - FIXED burst on the host port
   * - 18
     - ``PART_WIDENED``
     - none
     - victim choice widened beyond the class mask, counted only
   * - 19
     - ``PINNED_IN_SWEEP``
     - none
     - pinned line met by a sweep, counted only

Each log entry holds the unit that raised the event, the code, an address and an info field. The
unit numbers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Source
   * - 0 to 15
     - engine port of that number
   * - 16
     - host port
   * - 17
     - memory masters
   * - 24 to 31
     - bank 0 to bank 7

The log registers are listed below. They read the oldest entry, and reading does not remove it.

.. list-table::
   :header-rows: 1
   :widths: 24 12 20 44

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``ERR_LOG_STATUS``
     - 4:0
     - ``COUNT``
     - entries held, 0 to 16
   * - ``ERR_LOG_OVERFLOW``
     - 31:0
     - ``COUNT``
     - events not logged because the log was full
   * - ``ERR_LOG_CODE``
     - 4:0
     - ``CODE``
     - error code
   * -
     - 12:8
     - ``UNIT``
     - unit number
   * -
     - 31
     - ``VALID``
     - the log holds an entry
   * - ``ERR_LOG_INFO``
     - 4:0
     - ``ID``
     - request ID
   * -
     - 11:8
     - ``OPCODE``
     - opcode
   * -
     - 15:12
     - ``ATOMIC_OP``
     - atomic operation
   * - ``ERR_LOG_ADDR_LO``
     - 31:0
     - ``ADDR[31:0]``
     - byte address listed below, all 32 bits held
   * - ``ERR_LOG_ADDR_HI``
     - 7:0
     - ``ADDR[39:32]``
     - as above
   * - ``ERR_LOG_POP``
     - 31:0
     - none
     - a write removes the oldest entry, ignored when the log is empty

The address and info field of an entry depend on its event, as listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Event
     - Address
     - Info
   * - events of an engine port (units 0 to 15)
     - ``eng_req_addr`` as sent, whatever the opcode uses (also for ``TABLE_DISABLED``)
     - ``eng_req_id``, ``eng_req_opcode`` and ``eng_req_atomic_op`` as sent
   * - ``UNPIN_UNPINNED``, ``QUOTA_UNDERFLOW``
     - byte address of the line
     - sending port in bits 4 to 0
   * - ``DATA_CORRECTED``, ``DATA_UNCORR``
     - byte address of the 32-byte beat read, of the word for an atomic, or of the line for a
       bucket read
     - diagnostic only
   * - ``CORRUPT_CHAIN``
     - byte address of the bucket that holds the corrupt ``NEXT``
     - diagnostic only
   * - ``IO_FIXED_BURST``
     - address of the burst
     - diagnostic only
   * - every other event
     - byte address of the line
     - diagnostic only

For the UNPIN errors, bits 4 to 0 of ``ERR_LOG_INFO`` hold the sending port number (section
10.1), and its other bits are diagnostic only.

14.8 Bump Pointers
------------------

``BUMP_LO(b, t)`` and ``BUMP_HI(b, t)`` hold bank ``b``'s bump pointer for table ``t``
(section 8.6) as the byte address of the next line to allocate. Address bits
``6+BANK_BITS-1`` to 6 always read as ``b`` and ignore writes, so the pointer stays in its bank.
The reset value is ``b`` x 64. A write of ``OVF_BASE`` or ``OVF_LINES`` of table ``t`` sets every
bank's pointer of that table to its starting line. Software must quiesce a table before it writes one of its
pointers, because the bank's count of free overflow lines follows a pointer write a few cycles
later.

14.9 Interrupt
--------------

``IRQ_STATUS`` bits are set by the events below whatever ``IRQ_ENABLE`` holds, and cleared by
writing 1. ``IRQ_ENABLE`` has the same layout. ``irq`` is a registered output, high in the cycle
after any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set and low in the cycle after none is. After an
APB write to ``IRQ_STATUS`` or ``IRQ_ENABLE``, ``irq`` follows in the second cycle after the
write's access cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 24 66

   * - Bit
     - Name
     - Set by
   * - 0
     - ``UNCORRECTED``
     - codes 9, 11 and 13
   * - 1
     - ``CORRECTED``
     - codes 8, 10 and 12
   * - 2
     - ``PROTOCOL``
     - codes 1 to 5, 14 and 15
   * - 3
     - ``MEMORY``
     - codes 6 and 7
   * - 4
     - ``TABLE``
     - code 16
   * - 5
     - ``HOST``
     - code 17
   * - 6
     - ``LOG_OVERFLOW``
     - an event found the log full
   * - 7
     - ``MAINT_DONE``
     - ``MAINT_STATUS.DONE`` set

15 Reset and Initialization
===========================

``rst_n`` may be asserted at any time, asynchronously. It passes through a synchronizer and one
register stage of fan-out inside the block, and every control register is reset synchronously.
The internal reset therefore takes effect at the second rising edge of ``clk`` after ``rst_n``
falls. A transfer that completes in those two cycles is taken by logic that is not yet in
reset, and the reset then discards it. ``rst_n`` must be held low for at least 8 cycles of a
running ``clk``. The block has one clock domain, so this reset is the only one.

While the internal reset is asserted, and during the initialization sweep that follows it, no
port accepts a transfer. The engine ports return no credit and ``eng_rsp_valid``,
``eng_snp_valid`` and ``eng_snpr_ready`` are low. The host slave holds its ready signals low. The
memory masters hold ``awvalid``, ``wvalid`` and ``arvalid`` low. The APB slave holds
``apb_pready`` low until the internal reset ends, which is at most 4 cycles after ``rst_n``
rises. The sweep then writes every tag and state entry invalid, one set per cycle in every bank.
It ends, and the engine ports return their first credits, within ``NUM_SETS`` + 16 cycles after
``rst_n`` rises. ``STATUS.READY`` is 1 from then on. The host slave starts accepting transfers
when the sweep ends, which can be one cycle before the first credit pulse.

A reset in mid-traffic loses every L2 line, directory entry, pin, lock, queued request and
outstanding response. Dirty lines not yet written to memory are lost, and memory keeps what was
written before the reset. Engines must drop their L1 state, their credits and their outstanding
requests, and must not answer snoops received before the reset. The AXI connections of the
memory masters and of the host slave must be reset with the block, because a response to a
transaction issued before the reset is not expected.

The first access after reset sees the registers at their reset values, every table disabled,
an empty error log, zero counters and every bump pointer at its reset value. Every line is
absent, so the first request to any line is a miss that reads memory. Every pin is refused until
software writes the quotas.

16 Performance Targets
======================

The targets below are those of the requirements, measured on the performance build. Cycle
counts start in the cycle the request beat is accepted at the port.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Target
     - Limit
     - Measured by
   * - Unloaded read hit, first data beat
     - at most 14 cycles
     - ``ReadHitLatency``
   * - Unloaded resident probe hit, response
     - at most 18 cycles
     - ``ProbeHitLatency``
   * - All ports probing random keys in a resident table of single-bucket chains
     - at least 3.0 probes per cycle
     - ``ProbeThroughput``
   * - Any read or probe of a pinned line during that saturation test
     - at most 160 cycles
     - ``PinnedLatency``
   * - Streaming misses against a memory with 60-cycle latency
     - at least 90% of 64 bytes per cycle over both masters
     - ``StreamingMisses``, ``PrefetchStreamingOn``, ``PrefetchStreamingOff``

17 Model-Checking Results
=========================

The coherence protocol and the bank pipeline are model-checked in Murphi by explicit-state
search (rumur, deadlock detection ``stuck``). ``make model`` builds and runs every configuration
of section 17.2 under a limit of 300 s each. It fails when a model does not translate, compile
or finish within the limit, when a checked configuration reports an error, or when a must-fail
variant finishes without its expected counterexample. A must-fail
variant puts back a fault found in review, and its counterexample shows that the model can see
that fault.

17.1 Models
-----------

The two models are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 46 42

   * - Model
     - Agents and sizes
     - Properties
   * - Protocol
     - three L1 ports (symmetric), the host port, the directory of one bank with a line lock
       and a FIFO wait list per line, and memory, over two lines. Every port has FIFO
       channels for requests, responses, snoops and answers, so a snoop can overtake a
       response unless section 7.3 holds it. Each L1 has one request outstanding.
     - one writer or many readers across the L1s, no L1 copy left when a host write or hash
       update writes, every valid L1 copy and every read served by the L2 holding the latest
       write, inclusion with the port in the sharer vector, an absent line current in memory,
       and every started transaction draining
   * - Pipeline
     - stages B0 to B3 stepped together, three requesters offering reads and read-modify-write
       updates (one outstanding each), three lines, one set of two ways with way 0 pinned, two
       transaction entries, one write-back buffer slot, two replay slots and a fill buffer per
       entry. Memory read data and write responses arrive as separate events.
     - one lock per line and per way, one way per line, the pinned line stays, one write-back
       per line, a line in the write-back buffer is not resident, an absent line is current in
       memory, reads, updates and fills see the latest data, requests to one line complete in
       bank arrival order, and every request completes

The protocol model issues ReadShared, ReadUnique, Upgrade, WriteBack, Evict, hash update, host
read, full-line and partial host write, and L2 victims. An L1 also stores to a line in E or M
(E to M silently) and drops a line in S or E silently. Data is reduced to one freshness bit per
copy. Every write clears the bit in every other copy, including write-back buffer data,
messages in flight, the L2 line and memory, so a stale read is always detected. Any message
that a state does not expect is an error.

Deadlock is checked by a rule that may stop all new work in any state. A stopped state with
work left and no rule enabled is an error, so every transaction drains from every reachable
state. The pipeline model also checks that every request completes as a liveness property.

17.2 Runs
---------

The configurations run by ``make model`` are listed below with their results. Times were
measured on a shared eight-core machine under load from other jobs and vary by about a factor
of two between runs. The whole run takes 4 to 5.5 minutes.

.. list-table::
   :header-rows: 1
   :widths: 27 33 16 12 12

   * - Run
     - Configuration
     - Result
     - States
     - Time
   * - ``protocol_one_line``
     - three L1s, one line, host port, hash update, L2 victims
     - pass
     - 9,732,698
     - 83 to 124 s
   * - ``protocol_two_lines``
     - two L1s, two lines, L2 victims, no host port or hash update
     - pass
     - 4,567,676
     - 27 to 61 s
   * - ``protocol_count_at_queue``
     - as ``protocol_one_line``, responses counted as committed at queue entry
     - counterexample, as required
     - 1,873
     - under 1 s
   * - ``pipeline``
     - as section 17.1
     - pass
     - 293,216
     - 6 to 10 s
   * - ``pipeline_way_wait_on_lock``
     - as ``pipeline``, way-waiters on the wait list of a lock
     - liveness counterexample, as required
     - 309,048
     - 13 s
   * - ``pipeline_refetch_during_write_back``
     - as ``pipeline`` with two requesters, a refetch not held while the write-back buffer
       holds the line
     - counterexample, as required
     - 18,368
     - under 1 s

For a variant the state count is where the search stopped at the counterexample. It changes
from run to run because the search is multithreaded, and so does the first property reported
by ``protocol_count_at_queue`` (one writer, latest value or inclusion).

The full protocol configuration (three L1s, two lines, every agent) does not finish within the
five-minute limit. It was stopped past 19.8 million states with a million more queued, and
three L1s with two lines and L2 victims only was stopped past 14.7 million. The protocol is
therefore checked as the two cut-down configurations above.

17.3 Limits
-----------

The behaviour that each model leaves out is listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Model
     - Left out
   * - Protocol
     - two requests of one port to different lines meeting in the request channel, because each
       L1 has one request outstanding
   * -
     - a response for one line holding back a snoop for another line among three ports. The
       one-line run has no second line, and the two-line run has two L1s and no host port or
       hash update.
   * -
     - pinning, probes and atomics, which take the same directory paths as host read and hash
       update
   * -
     - memory latency (a fill or memory write is one step) and the write-back buffer, which
       the pipeline model covers
   * -
     - stores, WriteBack and Evict by an L1 to a line while its own hash update of that line is
       outstanding
   * -
     - the gap between commit and entry to the response queue, which only
       ``protocol_count_at_queue`` models. The delivery notice is taken when the L1 consumes
       the response, and a later notice only delays snoops.
   * - Pipeline
     - stages B4 to B6, data-slot reservation and the state bypass itself. B3 sees every older
       state write, so the bypass is assumed correct.
   * -
     - snoop jobs, hash chain locks, pin and unpin, prefetch, errors and scrubbing, two-flit
       parking, and more than one set
   * -
     - a younger request passing a parked older one (review DR-2). With one request per
       requester and woken replays issued ahead of new requests this cannot occur, and the model
       passes with the parked-line match switched off. DR-2 is checked by a directed test.

17.4 Counterexamples and Directed Tests
---------------------------------------

Each must-fail variant is listed below with the counterexample it produced and the outcome
required instead.

.. list-table::
   :header-rows: 1
   :widths: 22 42 36

   * - Variant
     - Counterexample
     - Required outcome
   * - ``protocol_count_at_queue`` (review case 1)
     - Ports 2 and 1 send ReadUnique of an absent line, port 2 first. Port 2's grant is not
       counted while port 1 is served, so the Invalidate to port 2 is sent at once and reaches
       it before the grant. Port 2 answers I with its request outstanding, then installs E,
       and port 1 is granted E, so two ports hold the line in E. With an L2 victim in place of
       port 1's ReadUnique, port 2 keeps E of a line that is not in the L2.
     - The Invalidate waits until port 2 has its grant. Port 2 answers E, port 1 is granted E
       and only port 1 holds the line.
   * - ``pipeline_way_wait_on_lock`` (review case 4)
     - One set has every way but one pinned. Requester 1 reads line A, a miss whose FILL locks
       the free way, and requester 0 updates line B in the next cycle and finds no victim.
       Requester 1 then sends another request to A. B joins the wait list of A's lock, so the
       lock is never released. B replays at every handover, finds no victim and parks again,
       and the second request to A waits for ever.
     - B waits on the set's way-wait list. A's fill completes and releases its lock, B evicts
       A and completes, and the second request to A misses and completes.
   * - ``pipeline_refetch_during_write_back``
     - One way is free. An update of line A misses, fills and leaves A dirty. A read of line B
       misses and evicts A into the write-back buffer. A's write response is held, and a read
       of A sends its fill while the buffer holds A, which returns stale memory data.
     - The read of A waits for A's write response and then fetches the updated line.

With three requesters ``pipeline_refetch_during_write_back`` first reports a request to one
line served out of order. That trace has not been analysed, so ``make model`` runs the variant
with two requesters.

The directed top-level test of each case is listed below with what it covers.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Variant
     - Test
     - Coverage
   * - ``protocol_count_at_queue``
     - ``ReviewCase1``
     - in part. The gap between the directory update and the response queue is inside the
       bank and cannot be held from the ports, so the test holds the grant at the port.
       Port 0 reads a line shared by port 1 with its response channel stalled in 95% of cycles,
       port 1 sends Upgrade 0 to 2 cycles later, and port 0 must end in I and port 1 in E. The
       form with an L2 victim has no directed test.
   * - ``pipeline_way_wait_on_lock``
     - ``WayWaitRelease``
     - in part. Every way of the set is locked by a fill whose read data memory holds back,
       and the waiting misses are reads and ReadUniques rather than an update. One fill is
       released, and every waiting miss must pass through that way in arrival order while the
       other fills are held. ``WayWaitPinned`` repeats the case with all but two ways pinned
       and two fills holding the rest.
   * - ``pipeline_refetch_during_write_back``
     - ``WriteBackRefetch``
     - the whole case, with a WriteBack from the owner in place of the update. The dirty line
       is evicted while its write response is held, its ReadUnique must not complete in 400
       cycles of the hold, and after a second eviction the line is read back against the reference
       model.
