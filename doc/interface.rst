==========================
Knighton-LLC interface
==========================

Knighton-LLC is a memory-side system-level cache. Request masters reach it through AXI4 request ports, each slice of the cache owns one AXI4 memory port, and software configures and observes it through one APB4 port. The cache holds no coherence state, so a request master sees it as memory with the ordering rules below. Everything runs on one clock (``clk_i``) with one active-low asynchronous reset (``rst_ni``).

This document gives what can be observed at the ports and registers. The structure behind them is described in *Knighton-LLC microarchitecture*.

.. contents::
   :local:
   :depth: 1

Parameters
==========

The top level is ``kn_top``. It has two supported configurations, and every other value follows from them.

.. list-table:: Parameters
   :header-rows: 1
   :widths: 30 20 20 30

   * - parameter
     - full size
     - layout build
     - meaning
   * - ``NUM_PORTS``
     - 10
     - 2
     - request ports
   * - ``NUM_CORE_PORTS``
     - 8
     - 1
     - ports 0 to ``NUM_CORE_PORTS``-1 are core ports, the rest are I/O ports
   * - ``NUM_SLICES``
     - 16
     - 2
     - slices, equal to the number of memory ports
   * - ``NUM_SETS``
     - 2,048
     - 256
     - sets per slice
   * - ways per slice
     - 16
     - 16
     - fixed
   * - lines per slice
     - 32,768
     - 4,096
     - ``NUM_SETS`` x 16
   * - capacity
     - 32 MiB
     - 512 KiB
     - 64-byte lines

The four sizes are parameters of ``kn_top``. ``kn_slice`` has no parameters and takes the same four values from the package ``kn_cfg_pkg``, of which a build reads one version (rtl/kn_cfg_full.f or rtl/kn_cfg_layout.f ahead of the design's file list). Every slice of a build is therefore one module. ``kn_top`` stops at elaboration when its parameters and ``kn_cfg_pkg`` give different sizes.

The package ``kn_pkg`` fixes the widths: ``KN_ID_W`` = 8 (request-port AXI ID), ``KN_ADDR_W`` = 48, ``KN_DATA_W`` = 512, ``KN_STRB_W`` = 64, ``KN_USER_W`` = 16 (ARUSER and AWUSER), ``KN_BUSER_W`` = 64 and ``KN_MEM_ID_W`` = 6.

Ports
=====

Every request-port signal is a packed array indexed by port, for example ``input logic [NUM_PORTS-1:0][KN_ADDR_W-1:0] s_axi_araddr_i``. Memory-port signals are packed arrays indexed by slice, and slice s drives memory port s. The tables give the width of one element.

.. list-table:: Clock, reset and interrupt
   :header-rows: 1
   :widths: 25 10 10 55

   * - signal
     - dir
     - width
     - meaning
   * - ``clk_i``
     - in
     - 1
     - the only clock (425 MHz target)
   * - ``rst_ni``
     - in
     - 1
     - active-low asynchronous reset, synchronized on deassertion inside the block
   * - ``irq_o``
     - out
     - 1
     - level interrupt, active high

.. list-table:: Request ports (per port)
   :header-rows: 1
   :widths: 25 10 10 55

   * - signal
     - dir
     - width
     - meaning
   * - ``s_axi_awvalid_i``, ``s_axi_awready_o``
     - in, out
     - 1, 1
     - AW handshake
   * - ``s_axi_awid_i``
     - in
     - 8
     - write ID
   * - ``s_axi_awaddr_i``
     - in
     - 48
     - byte address
   * - ``s_axi_awlen_i``
     - in
     - 8
     - beats minus one (0 to 3 served)
   * - ``s_axi_awsize_i``
     - in
     - 3
     - bytes per beat as a power of two (0 to 6 served)
   * - ``s_axi_awburst_i``
     - in
     - 2
     - INCR or WRAP served, FIXED answered with SLVERR
   * - ``s_axi_awlock_i``
     - in
     - 1
     - exclusive access
   * - ``s_axi_awcache_i``, ``s_axi_awprot_i``, ``s_axi_awqos_i``, ``s_axi_awregion_i``
     - in
     - 4, 3, 4, 4
     - accepted and ignored
   * - ``s_axi_awuser_i``
     - in
     - 16
     - request attributes (see Request attributes)
   * - ``s_axi_wvalid_i``, ``s_axi_wready_o``
     - in, out
     - 1, 1
     - W handshake
   * - ``s_axi_wdata_i``, ``s_axi_wstrb_i``, ``s_axi_wlast_i``
     - in
     - 512, 64, 1
     - write data, byte strobes, last beat (not used, see Bursts)
   * - ``s_axi_bvalid_o``, ``s_axi_bready_i``
     - out, in
     - 1, 1
     - B handshake
   * - ``s_axi_bid_o``, ``s_axi_bresp_o``
     - out
     - 8, 2
     - write ID and response
   * - ``s_axi_buser_o``
     - out
     - 64
     - old value of an atomic, 0 for every other write
   * - ``s_axi_arvalid_i``, ``s_axi_arready_o``
     - in, out
     - 1, 1
     - AR handshake
   * - ``s_axi_arid_i``, ``s_axi_araddr_i``, ``s_axi_arlen_i``, ``s_axi_arsize_i``, ``s_axi_arburst_i``, ``s_axi_arlock_i``
     - in
     - 8, 48, 8, 3, 2, 1
     - as for AW
   * - ``s_axi_arcache_i``, ``s_axi_arprot_i``, ``s_axi_arqos_i``, ``s_axi_arregion_i``
     - in
     - 4, 3, 4, 4
     - accepted and ignored
   * - ``s_axi_aruser_i``
     - in
     - 16
     - request attributes
   * - ``s_axi_rvalid_o``, ``s_axi_rready_i``
     - out, in
     - 1, 1
     - R handshake
   * - ``s_axi_rid_o``, ``s_axi_rdata_o``, ``s_axi_rresp_o``, ``s_axi_rlast_o``
     - out
     - 8, 512, 2, 1
     - read ID, data, response, last beat

.. list-table:: Memory ports (per slice)
   :header-rows: 1
   :widths: 25 10 10 55

   * - signal
     - dir
     - width
     - meaning
   * - ``m_axi_awvalid_o``, ``m_axi_awready_i``
     - out, in
     - 1, 1
     - AW handshake
   * - ``m_axi_awid_o``, ``m_axi_awaddr_o``
     - out
     - 6, 48
     - write-tracking index, line-aligned address
   * - ``m_axi_awlen_o``, ``m_axi_awsize_o``, ``m_axi_awburst_o``
     - out
     - 8, 3, 2
     - always 0, 6 and INCR
   * - ``m_axi_awcache_o``, ``m_axi_awprot_o``
     - out
     - 4, 3
     - always 4'b0011 and 3'b000
   * - ``m_axi_wvalid_o``, ``m_axi_wready_i``
     - out, in
     - 1, 1
     - W handshake
   * - ``m_axi_wdata_o``, ``m_axi_wstrb_o``, ``m_axi_wlast_o``
     - out
     - 512, 64, 1
     - line data, byte strobes, always 1
   * - ``m_axi_bvalid_i``, ``m_axi_bready_o``
     - in, out
     - 1, 1
     - B handshake
   * - ``m_axi_bid_i``, ``m_axi_bresp_i``
     - in
     - 6, 2
     - write-tracking index and response
   * - ``m_axi_arvalid_o``, ``m_axi_arready_i``
     - out, in
     - 1, 1
     - AR handshake
   * - ``m_axi_arid_o``, ``m_axi_araddr_o``
     - out
     - 6, 48
     - MSHR index, line-aligned address
   * - ``m_axi_arlen_o``, ``m_axi_arsize_o``, ``m_axi_arburst_o``, ``m_axi_arcache_o``, ``m_axi_arprot_o``
     - out
     - 8, 3, 2, 4, 3
     - always 0, 6, INCR, 4'b0011 and 3'b000
   * - ``m_axi_rvalid_i``, ``m_axi_rready_o``
     - in, out
     - 1, 1
     - R handshake
   * - ``m_axi_rid_i``, ``m_axi_rdata_i``, ``m_axi_rresp_i``, ``m_axi_rlast_i``
     - in
     - 6, 512, 2, 1
     - MSHR index, line data, response, last beat (always 1)

.. list-table:: APB4 port
   :header-rows: 1
   :widths: 25 10 10 55

   * - signal
     - dir
     - width
     - meaning
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1, 1, 1
     - APB4 control
   * - ``apb_paddr_i``
     - in
     - 16
     - byte address of the register
   * - ``apb_pwdata_i``, ``apb_pstrb_i``, ``apb_pprot_i``
     - in
     - 32, 4, 3
     - write data, strobes (must be 4'b1111 on writes), protection (ignored)
   * - ``apb_prdata_o``, ``apb_pready_o``, ``apb_pslverr_o``
     - out
     - 32, 1, 1
     - read data, ready, error

Request attributes
==================

ARUSER and AWUSER carry the same fields. The stash hint and the atomic opcode exist on AWUSER only and read as zero on ARUSER.

.. list-table:: AxUSER fields
   :header-rows: 1
   :widths: 12 18 70

   * - bits
     - field
     - meaning
   * - [5:0]
     - partition
     - partition ID 0 to 63
   * - [7:6]
     - allocation hint
     - 0 normal (insert at RRPV 2), 1 retain (RRPV 0), 2 stream (RRPV 3), 3 no-allocate
   * - [8]
     - stash
     - stash hint, AWUSER only, honoured on I/O ports and ignored on core ports
   * - [12:9]
     - atomic opcode
     - AWUSER only. 0 none, 1 ADD, 2 SWAP, 3 CAS, 4 SMIN, 5 SMAX, 6 UMIN, 7 UMAX, 8 AND, 9 OR, 10 XOR, 11 to 15 malformed
   * - [15:13]
     - reserved
     - ignored

A read with the no-allocate hint that misses fetches the line for its reader without keeping it. A write or stash with the no-allocate hint is written in place on a hit and written around to memory on a miss. An atomic with the no-allocate hint that misses fetches the line, applies the operation and writes the result to memory without keeping the line. The no-allocate hint overrides the stash hint. AxCACHE, AxPROT, AxQOS and AxREGION have no effect, because a memory-side cache is transparent to them.

Address mapping
===============

A line is 64 bytes and its line address is PA[47:6]. Each line belongs to exactly one slice. With b = log2(``NUM_SLICES``), bit i of the slice index is the XOR of every line-address bit PA[6+j] for which j mod b equals i. At the full size this XORs the eleven 4-bit groups of the line address, and at the layout size it is the parity of PA[47:6]. Inside the slice, the set index is the low log2(``NUM_SETS``) bits of the line address and the tag is the rest (31 bits at the full size, 34 at the layout size).

As an example, take PA 0x1234_5678_9AC0 at the full size. The line address is 0x48_D159_E26B. Its 4-bit groups from the bottom are B, 6, 2, E, 9, 5, 1, D, 8, 4 and 0, whose XOR is 0xD, so the line lives in slice 13. The set is 0x26B (PA[16:6]) and the tag is 0x91A_2B3C (PA[47:17]). At the layout size the same line goes to slice 1 (the parity of the line address is 1), set 0x6B and tag 0x48D1_59E2.

Bursts
======

Each port serves INCR and WRAP bursts of 1 to 4 beats with any AxSIZE from 1 byte to 64 bytes. Beat addresses follow the AXI4 rules. An INCR burst may start at an address that is not aligned to AxSIZE, in which case the first beat covers the bytes from the start address to the end of its AxSIZE container. A WRAP burst must be of 1, 2 or 4 beats and start aligned to AxSIZE, and it wraps inside the block of (beats x 2^AxSIZE) bytes that holds it. A burst that crosses a 4 KiB boundary is served at the addresses it gives.

Every beat falls inside one line, because its container is at most 64 bytes and aligned. The port splits a burst into line requests, one for each run of consecutive beats in the same line, in beat order. A burst therefore gives 1 to 4 line requests, and each line request carries the burst's attributes and 1 to 4 of its beats. An INCR burst never visits a line twice. A WRAP burst can, and it then gives two line requests to that line, which are applied in beat order.

For example, a WRAP read of 4 beats of 32 bytes at 0x1060 visits 0x1060, 0x1000, 0x1020 and 0x1040. It gives three line requests: line 0x1040 (beat 0), line 0x1000 (beats 1 and 2) and line 0x1040 again (beat 3). An INCR write of 4 beats of 64 bytes at 0x2010 gives four line requests. The first covers bytes 0x2010 to 0x203F, and the others cover the whole lines 0x2040, 0x2080 and 0x20C0.

Write data uses the byte lanes of its address (lane = address[5:0]), as AXI4 places it. A byte is written only if its strobe is set and its lane lies inside the beat's active bytes, so strobes outside the active bytes are ignored. A line request is a full-line write when its beats together write all 64 bytes of the line, and a partial write otherwise. A partial write with no strobe set is still performed as a write of no bytes. Each R beat carries the whole line that holds its address, with every byte on its own lane, so the active bytes are where AXI4 puts them and the other lanes hold the rest of the line.

A port accepts W beats only for the oldest write whose AW it has accepted and whose beats are not all in. It takes the number of beats from AWLEN and does not use WLAST, which the master must still set on exactly the last beat as AXI4 requires.

A port reserves a slot of its 128-line read reorder buffer for every line request of a read burst and one entry of its 64-entry write-response tracker for every write burst. It accepts an AR only while at least 4 slots are free, whatever the length of the burst, so even a one-line read waits while only 1 to 3 slots are free. It accepts an AW only while a tracker entry is free. A tracker entry is freed when its B is presented, before the B handshake. A reorder-buffer slot is freed when the last beat taken from its line request is presented on R, before the R handshake, except that the slot of a burst's first line request is freed with the burst's last beat. A port therefore has at most 128 read line requests outstanding and at most 64 write bursts whose B has not been presented.

Responses
=========

A read burst returns exactly (ARLEN+1) beats and every beat carries the response of its line request. A write burst returns one B whose BRESP is the worst response of its line requests, in the order DECERR, SLVERR, EXOKAY, OKAY. BUSER is zero except for an atomic.

.. list-table:: Responses
   :header-rows: 1
   :widths: 40 60

   * - request
     - response
   * - read, INCR or WRAP, served
     - OKAY on every beat, with the latest data
   * - exclusive read whose bytes lie in one line
     - EXOKAY, and the monitor of (port, ARID) is set to the line
   * - exclusive read whose bytes span two lines
     - OKAY, served as a normal read, no monitor is set
   * - read with FIXED burst, ARLEN above 3, ARSIZE above 6, WRAP of 3 beats, or WRAP not aligned to ARSIZE
     - SLVERR on ARLEN+1 beats with zero data, answered at the port
   * - read of a line with an uncorrectable data error
     - SLVERR on every beat of that line request
   * - read whose set has an uncorrectable tag error
     - SLVERR on every beat of that line request
   * - read miss whose fill returns SLVERR or DECERR
     - the memory's response on every beat of that line request
   * - write, served
     - OKAY
   * - exclusive write with a valid monitor for (port, AWID, line)
     - written, EXOKAY
   * - exclusive write without such a monitor
     - not written, OKAY
   * - exclusive write whose bytes span two lines
     - not written, OKAY
   * - write with FIXED burst, AWLEN above 3, AWSIZE above 6, WRAP of 3 beats, or WRAP not aligned to AWSIZE
     - W beats consumed, nothing written, SLVERR, answered at the port
   * - atomic
     - OKAY with the old value in BUSER
   * - malformed atomic
     - nothing written, SLVERR with BUSER 0, answered at the port
   * - partial write with a strobed byte in a granule that holds an uncorrectable error and that the write does not cover completely
     - bytes stored, granule kept uncorrectable, SLVERR
   * - write whose set has an uncorrectable tag error
     - not written, SLVERR
   * - write merged into a fill that returns SLVERR or DECERR
     - not written, the memory's response
   * - write-around that memory answers with an error
     - OKAY at the port (acknowledged before memory answered), the error is logged

The block never produces DECERR itself. Error data on R beats other than those answered at the port is unspecified.

Atomics
=======

An atomic is a write with a nonzero atomic opcode in AWUSER[12:9]. It is served from any port, is applied to the line in its slice as one indivisible read-modify-write, and returns the old memory value in BUSER.

An atomic must be one beat (AWLEN 0) of INCR or WRAP with AWLOCK 0. The operand size is 32 bits with AWSIZE 2 and 64 bits with AWSIZE 3 for every opcode except CAS. CAS carries both a compare and a swap value, so it uses AWSIZE 3 for 32-bit operands and AWSIZE 4 for 64-bit operands. AWADDR must be aligned to 2^AWSIZE, so an atomic never crosses a line. The memory operand is the operand-size bytes at AWADDR. The operand in WDATA sits in the byte lanes starting at AWADDR[5:0], little-endian. For CAS the compare value is in those lanes and the swap value in the next operand-size lanes. WSTRB is ignored. Any other shape, and an opcode of 11 to 15, is malformed.

.. list-table:: Atomic operations (old = memory operand, op = WDATA operand)
   :header-rows: 1
   :widths: 15 85

   * - opcode
     - new memory value
   * - 1 ADD
     - old + op, wrapping
   * - 2 SWAP
     - op
   * - 3 CAS
     - swap value if old equals the compare value, else old
   * - 4 SMIN, 5 SMAX
     - signed minimum or maximum of old and op
   * - 6 UMIN, 7 UMAX
     - unsigned minimum or maximum of old and op
   * - 8 AND, 9 OR, 10 XOR
     - bitwise old and op, old or op, old xor op

BRESP is OKAY and BUSER holds the old value (zero-extended for 32-bit operands) for every opcode, also for a CAS that did not swap. An atomic gets SLVERR with BUSER 0 and leaves memory unchanged when it is malformed, when its granule or its set has an uncorrectable error, and when its fill fails (the memory's SLVERR or DECERR is passed on).

As a CAS example, a 64-bit CAS of the doubleword at 0x4000_0010 in partition 5 uses AWADDR 0x4000_0010, AWLEN 0, AWSIZE 4, AWBURST INCR and AWUSER 0x0605 (opcode 3 in bits 12:9 and partition 5). Its WDATA holds the compare value 5 in lanes 16 to 23 and the swap value 9 in lanes 24 to 31. If the doubleword holds 5, it becomes 9 and the B carries OKAY with BUSER 5. If it holds 7, it stays 7 and the B carries OKAY with BUSER 7. Note that a 64-bit CAS needs a 16-byte-aligned operand, because the alignment follows AWSIZE.

Exclusive accesses
==================

Each slice holds 64 exclusive monitors. A monitor is keyed by request port and AXI ID and holds one line address. An exclusive read whose bytes lie in one line sets the monitor of (port, ARID) in the line's slice to that line, reusing the pair's monitor in that slice if it has one and otherwise taking a free monitor. Only when all 64 are in use is the least recently set monitor replaced. An exclusive read whose fill fails gets the memory's response and sets no monitor. Any write, atomic or stash to a line that is performed (as a hit, an allocation or a write to memory) clears every monitor on that line, whichever port and ID it came from, including the monitor that a successful exclusive write used. A cleared monitor is free again. A write that is not performed clears nothing. Examples are a failed exclusive write, a write rejected for an uncorrectable tag and a write merged into a fill that fails. Maintenance, scrub, fills and evictions leave the monitors alone.

An exclusive write succeeds when the monitor of (port, AWID) in the line's slice holds the line. The check is made at line granularity and does not compare the size of the earlier read. Because monitors live in slices, a pair that has made exclusive reads to lines in two slices holds a monitor in each, and an exclusive write to either line can succeed. Software that pairs each exclusive write with the exclusive read just before it on the same ID sees normal AXI4 exclusive behaviour.

Ordering
========

The block keeps the AXI4 ordering rules of each request port, across slices too.

* Read bursts of one port with the same ARID return in AR order, even when their lines live in different slices. Bursts never interleave on a port's R channel. A burst starts once its first line request has its data, so RVALID can fall between its beats while a later line request's data is still on its way.
* Write bursts of one port with the same AWID get their B responses in AW order.
* Bursts with different IDs, and bursts of different ports, are not ordered against each other.
* The read and write channels are independent. A read whose AR handshake comes after the B handshake of a write returns that write's bytes or newer ones, whichever port the two used.
* Writes of one port to one line take effect in AW order, whatever their IDs, because a port's writes reach a slice through one queue.

A read and a write that are in flight together to overlapping bytes are not ordered, and either may take effect first. Each line request is applied to its line as one step, so a read line request sees a write line request to the same line either completely or not at all, and never a mix of old and new bytes within the line. A burst that spans several lines can see a write to one line and not yet a write to another.

Requests that meet
------------------

Two requests to one line always meet in the same slice, which serializes them. The table gives the outcome for every case where two requests, or a request and an internal operation, meet on one line or one resource. "Free" means that either order can happen and the testbench must accept both.

.. list-table:: Meeting cases
   :header-rows: 1
   :widths: 30 70

   * - case
     - outcome
   * - two writes to one line from different ports
     - order free. The slice applies the line requests one after the other in the order it picks them, and overlapping bytes end with the later one.
   * - two writes to one line from one port
     - applied in AW order
   * - a write and a read of the same bytes in flight together
     - order free, per line request as described above
   * - exclusive reads from two ports, then exclusive writes from both
     - the first exclusive write that the slice applies gets EXOKAY and clears both monitors, the second gets OKAY and writes nothing. Which one is first is free.
   * - exclusive write and an ordinary write, atomic or stash to the line
     - order free. If the other request is applied first, the exclusive write fails.
   * - atomic and a write, or two atomics, to one line
     - order free. Each atomic reads and writes the line in one step, and its old value includes every request applied before it.
   * - stash, or any write, to a line with a pending miss
     - the request joins the miss and is applied to the fetched line in arrival order. Its B carries the fill's response. If the pending miss is a read with the no-allocate hint, the write, stash or atomic instead waits until that read has completed and is then served on its own.
   * - read of a line whose dirty victim is still waiting to be written to memory
     - the read gets the latest data, either forwarded from the write-back entry or read from memory after that write completes
   * - maintenance and traffic on one line
     - order free. The maintenance operation on a line is ordered with requests like any request, so a write applied before it is cleaned or dropped with the line, and a write applied after it stays in the cache.
   * - atomic or exclusive access and a flush of its line
     - order free. An atomic that finds the line flushed fetches it again from memory and gives the same result. Monitors survive maintenance.
   * - partition table write and traffic
     - requests picked by a slice after the write completes use the new entry, requests before it use the old one. A stash in flight during the write may use either stash quota (see "Stashing").
   * - ECC correction and a write to the same line
     - order free, no write is lost. The correction rereads the line when it runs, so it writes back whatever the line holds then.
   * - way power-down and traffic
     - order free, no data is lost. A line in the way still hits until the flush reaches its set, and after that it misses and is allocated in another way.
   * - scrub step and traffic
     - order free. A scrub step reads a line like any request and skips a pending way.
   * - two misses to one line
     - one memory read, and the second request joins the first

Memory ports
============

Slice s drives memory port s and sends it only single-beat transactions of one whole line: ``AxLEN`` 0, ``AxSIZE`` 6, ``AxBURST`` INCR, ``AxCACHE`` 4'b0011, ``AxPROT`` 3'b000 and a 64-byte-aligned address. A memory port has at most 64 reads outstanding (ARID is the MSHR index, 0 to 63) and at most 64 writes outstanding (AWID is the write-tracking index, 0 to 63). At most one transaction per line address is outstanding on a memory port at any time, so the memory may reorder responses freely across IDs. AW and W of one write can be presented in either order, and W beats follow the order of their AWs.

The memory sees these transactions:

.. list-table:: Memory transactions
   :header-rows: 1
   :widths: 30 70

   * - transaction
     - cause and strobes
   * - read
     - a miss that fetches (allocating or not), unless its line is forwarded from a write-back entry
   * - write-back
     - eviction of a dirty line and cleaning by a maintenance command. Every strobe is set except those of granules that hold an uncorrectable error.
   * - write-around
     - a write that misses and does not allocate (I/O write without stash hint other than an atomic, stash over its quota, no-allocate hint, no allocation candidate). It carries the request's own bytes and strobes.
   * - no-allocate merge
     - an atomic miss with the no-allocate hint, after its fill. Its data is the merged line, and its strobes are set for the atomic's operand bytes and the bytes of the writes that joined the miss. If the fill failed or nothing was merged, the write is still sent with every strobe clear.

A full-line write or stash that allocates does not read memory, and neither does a miss whose line is forwarded from the youngest write-back entry of that line. Forwarding happens only when that entry holds the whole line and its W has not yet been accepted by the memory. Otherwise the miss waits until every write of the line has its B and then reads memory. A memory read error (RRESP SLVERR or DECERR) is passed to every request that waited for the line, the writes merged into that fill are dropped, the line is not kept, and the error is counted and logged with the line address. A memory write error (BRESP other than OKAY) is counted and logged with the line address. Its data may be lost, and the request that caused it has already been answered.

After a clean or clean-and-invalidate command completes, every line in its scope that was dirty when the command started, and not written since, has been written to memory and has its B. In particular, after a clean of all lines that starts when no request is in flight, memory holds the latest value of every byte, except bytes of granules with an uncorrectable error.

Partitions
==========

Every request carries a partition ID in AxUSER[5:0], and every line in a slice records the partition of the request that allocated it. Lines are shared, so a request hits any line, whatever partition owns it. Each slice holds its own copy of the 64-entry partition table and its own counters, so every quota, counter and regulator below is per slice.

.. list-table:: Partition state (per slice and partition)
   :header-rows: 1
   :widths: 25 75

   * - state
     - rule
   * - way mask
     - the ways in which the partition may allocate
   * - capacity quota
     - the most lines the partition may hold by allocation
   * - stash quota
     - the most lines of the partition that may carry the stash bit
   * - occupancy
     - valid lines owned by the partition, pending lines included
   * - stash occupancy
     - valid lines owned by the partition with the stash bit set
   * - hits, misses
     - line requests of the partition (by AxUSER) that hit or missed
   * - memory bytes
     - 64 for every memory read and every memory write issued for the partition
   * - token bucket
     - regulates the partition's misses

Victims
-------

A miss of partition p that may allocate picks its victim among the candidates, which are the ways in p's mask that are powered and do not hold a pending line. No bound is given on how long a fetched line stays pending after the R handshake of its fill, so the victim choice in a set is free while a line filled in it may still be pending. An invalid candidate is taken first (the lowest one), and otherwise the lowest candidate with the largest RRPV, after aging the candidates as 2-bit RRIP does. Every read or write hit, atomics and stashes included, sets the line's RRPV to 0 unless the request carries the no-allocate hint. The quota then applies as follows.

* Below its quota, p allocates in any candidate.
* At its quota, the candidates are p's own lines among them, and the victim is chosen from those by the rule above, aging only them. If p has none there but owns lines in other powered, not pending ways of the set, it evicts one of those and the miss is served without allocation.
* Above its quota, which happens after the quota is lowered, p evicts one of its own lines in the set (a way outside its mask first) and the miss is served without allocation.
* Below its quota with no candidate, p evicts nothing and the miss is served without allocation. At or above its quota, p evicts only as in the two cases above, and with no own line to evict the miss is likewise served without allocation.

The own line evicted in the second and third case is the lowest own way outside p's mask, or the lowest own way inside it when there is none outside, whatever the RRPVs. A write or atomic in these cases evicts only a clean own line, because its own write to memory already takes the one memory write that an operation may start. When every such own line is dirty, it evicts nothing.

An allocation therefore never raises occupancy above the quota, and a partition above its quota loses one line per read miss in a set where it owns one. A line in a way that p's mask no longer includes still hits and is written in place, and it leaves when it is replaced or evicted as above. A miss served without allocation behaves as with the no-allocate hint. For example, a partial core write in a set with no candidate is written around to memory and answered OKAY, and a memory error on that write-around is only logged.

Counters
--------

A line request is counted once, when its slice commits it, as a hit if its tag matched a valid way (a pending line included) and as a miss otherwise. Requests answered at the port, requests rejected for an uncorrectable tag error, and internal operations are not counted. Memory bytes are counted when the AR or AW handshake happens. Fills and write-arounds count for the partition of the request, and write-backs count for the partition recorded in the line.

Regulator
---------

Each slice keeps one token bucket for each partition, with a signed balance in whole tokens. The slice refills the 64 buckets in turn, one every 4 cycles, so each bucket gets RATE tokens once every 256 cycles and is then capped at BURST. Every miss of the partition (as counted above) takes one token when it commits. While the regulator is enabled, the slice picks no new request of the partition while its balance is zero or below. Replays of requests already picked go on, so the balance can fall below zero by the misses already in flight. A write of PART_REGULATOR sets the balance to BURST in every slice, even when it rewrites the same values, and a write of PART_WAY_MASK or PART_QUOTA leaves the enable and the balance as they are. A disabled regulator admits every request.

The long-run miss rate of a partition in one slice is therefore at most RATE/256 lines per cycle, which is RATE x 106.25 MB/s of memory reads at 425 MHz. Over any window of T cycles the partition commits at most BURST + RATE x (T / 256 + 1) + 16 misses in a slice. The extra RATE is there because a window of T cycles can hold T / 256 + 1 refills, and the 16 covers requests picked before earlier misses took their tokens. Hits of the partition wait too while the balance is not positive. A request waiting for tokens also holds the requests behind it in the same port queue, whatever their partition, so partitions that must not affect each other should use separate ports.

Stashing
========

A write from an I/O port with the stash hint set (AWUSER[8]) and without the no-allocate hint is a stash. On a core port the hint is ignored and on an atomic it has no effect.

A stash is charged to the partition that owns the line after the stash. On a miss that allocates, that is the stash's own partition (AxUSER), which the new line joins. On a hit it is the partition recorded in the line, because the line keeps its partition and way and does not move to the stashing partition. A stash sets a line's stash bit only while the stash occupancy of the charged partition is below that partition's stash quota. The stash quota of the stashing partition plays no part in a hit.

.. list-table:: Stash policy
   :header-rows: 1
   :widths: 30 35 35

   * - case
     - hit (charged to the line's partition)
     - miss (charged to the stash's partition)
   * - charged partition below its stash quota
     - written, stash bit set
     - full line: allocated without a memory read. Partial: allocated with fetch-merge. The stash bit is set in both.
   * - charged partition at or above its stash quota
     - written, stash bit left as it was
     - written around to memory
   * - I/O write without stash hint other than an atomic
     - written
     - written around to memory

A stash hit on a line whose stash bit is already set changes no stash occupancy and is written whatever the quotas. It still counts as a hit (see "Counters"). A stash hit on a line whose partition is at or above its stash quota is written and leaves the stash bit clear. So the partition whose stash occupancy is raised is always the partition whose stash quota was checked, and no partition's stash occupancy rises while it is at or above its stash quota.

The stash occupancy compared is the one left by every request that the slice applied before the stash. Stashes of several partitions onto lines of one partition are therefore charged one after the other, in the order the slice applies them. For example, partition 2 has a stash quota of 3 and holds two stashed lines. Stashes of partitions 1 and 5 hit two clean lines of partition 2 back to back. The first sets its line's stash bit, the second leaves its line's bit clear, and the stash occupancy of partitions 1 and 5 does not change.

A stash that allocates also follows the victim rules above, and when it cannot allocate it is written around. The stash quota is checked before the victim is chosen, so a stash miss of a partition at its stash quota is written around even when its victim would be one of that partition's stashed lines. A stash that joins a pending miss of its line (see "Requests that meet") sets no stash bit and changes no stash occupancy, so the line carries the stash bit only if the miss that allocated it was a stash.

A line keeps its stash bit until its first read hit from a core port, which clears it, or until it leaves the cache. Clearing the bit lowers the stash occupancy of the line's partition. Lowering a stash quota never clears stash bits, so a partition can stay above a lowered stash quota until its stash lines are read by a core port or leave the cache, and none of its lines gets the stash bit meanwhile. A slice applies a stash quota write to the stashes that it decides after the write, which can include a stash picked a few cycles before it. A stash in flight when a partition table write completes may therefore be decided with the old or the new stash quota.

Policy summary
--------------

.. list-table:: Request policy
   :header-rows: 1
   :widths: 28 32 40

   * - request
     - hit
     - miss
   * - read
     - data
     - allocate with fetch, RRPV from the hint
   * - read, no-allocate hint
     - data, RRPV unchanged
     - fetch without allocation
   * - core write, full line
     - written
     - allocate without fetch
   * - core write, partial
     - read-modify-write
     - allocate with fetch-merge
   * - any write, no-allocate hint
     - written
     - written around
   * - atomic (any port)
     - read-modify-write with the ALU
     - allocate with fetch, ALU applied to the fetched line
   * - atomic, no-allocate hint
     - read-modify-write with the ALU
     - fetch without allocation, result written to memory

ECC at the ports
================

SECDED protects each 64-bit data granule (72-bit codeword) and each tag entry (see ECC_INJECT for the codeword layouts). Every access that reads a data row checks all eight granules of the line, whatever bytes it needs. These are read hits, read-modify-writes (partial writes, atomics, ECC corrections), victim reads and scrub reads. Every lookup checks the tag entries of all 16 ways of its set.

* A single-bit data error is corrected in the data used, so the request gets OKAY and correct data. The slice then runs an ECC correction, which rereads the line and writes it back with the error removed.
* A double-bit data error makes a read return SLVERR on every beat of that line request and an atomic return SLVERR. The granule keeps failing until a write covers all eight of its bytes. A partial write stores its bytes into such a granule with check bits that always decode as uncorrectable (the correct check bits with codeword bits 64 and 65 inverted) and gets SLVERR. Other uncorrectable granules in the row are rewritten the same way and do not affect the response.
* A dirty line evicted or cleaned with an uncorrectable granule is written to memory with that granule's eight strobes cleared, so memory keeps its older bytes there.
* A single-bit tag error is corrected for the lookup and the corrected entry is written back by the same operation.
* A double-bit tag error in a way that holds a pending line is repaired from the miss's own copy of the tag, and the operation goes on normally. An operation whose set has several such ways repairs the lowest first and passes the tag pipeline once more for each further way, so it is answered a few cycles later with the outcome it would have had if all of them had been repaired at once.
* A double-bit tag error in any other way invalidates that way, whose contents are lost even if dirty, and a request that found it gets SLVERR and is not performed. A maintenance, way power-down, scrub or ECC-correction operation still acts on its own way when that way's entry is sound, and leaves a lost way of its own to the invalidation, so it never cleans or counts a line by an uncorrectable codeword. The invalidated way lowers occupancy, and stash occupancy, of the partition that really held it, and only if it held a valid line, with a stashed one for the stash count. For this each tag entry also keeps a separately protected copy of its valid, stash and partition, which counts the lost line and which ECC_INJECT does not reach. An error in that copy is corrected like a single-bit tag error and reported as TAG_CORR of its way. A way whose entry and copy are both uncorrectable lowers no counter.

Each data-row read that finds an error reports one event, DATA_UNCORR if any granule is uncorrectable and DATA_CORR otherwise, with the lowest failing granule of that kind. ECC corrections report nothing of their own. Each lookup reports one TAG_CORR or TAG_UNCORR event for every way whose tag entry has an error. A pass that leaves a pending way for a later pass reports, of the uncorrectable ways, only the one it repairs, and the next passes of the same operation report the others, so the operation still reports each of them once. An error that several accesses find before it is corrected is reported by each of them, so a directed test that counts events must run without other traffic to the line and with the scrubber off.

Maintenance
===========

Software starts one command at a time through MAINT_CMD. Clean writes every dirty line in the scope to memory and leaves it valid and clean. Invalidate drops every line in the scope without writing it, so dirty data is discarded. Clean-and-invalidate writes dirty lines and then drops them. The scope is a PA range of whole lines, every line owned by one partition, or every line.

Commands run while traffic continues. Each slice walks its share of the scope as internal operations, which wait for pending misses and for writes in flight to the line before they act, and which get pick slots according to INTERNAL_SHARE. A command completes when every slice has finished its walk and every memory write that was outstanding when the command started, or that the command caused, has its B. STATUS.MAINT_BUSY then falls and IRQ_STATUS.MAINT_DONE is set. Invalidation updates occupancy and stash occupancy. Monitors and the partition table are not changed.

Way power-down and power-up
===========================

A WAY_POWER write that clears bit w powers way w down in every slice. From the end of that write, no allocation picks way w. Each slice then cleans and invalidates every line of way w, waits for the resulting writes to get their B, and stops the way's RAMs, whose contents are then lost. A powered-down way never hits and is skipped by the scrubber and by maintenance walks.

A write that sets bit w powers way w up. Each slice writes every tag entry of the way invalid, one set per cycle (``NUM_SETS`` cycles), without taking pick slots, and the way becomes a candidate again. STATUS.POWER_BUSY stays 1 until every slice has finished every change of that write, and IRQ_STATUS.POWER_DONE is then set. Partition masks are not changed by power changes, so a partition whose mask holds only powered-down ways is served without allocation.

Scrubber
========

When SCRUB_CTRL.ENABLE is set, each slice offers one scrub step for picking every INTERVAL cycles, stepping through ways within a set and then through sets, and wrapping at the end. After reset the scrubber starts at set 0, way 0, and when it is enabled again it resumes where it stopped. A step looks up the tag entries of its set like any lookup and reads the data row of its way if the way is powered, valid and not pending. It corrects what it can (by an ECC correction) and reports every error with ERR_LOG_INFO.SCRUB set. Scrub steps are internal operations and share pick slots according to INTERNAL_SHARE. The interval counts from the cycle in which a step is offered, and the next step is offered only after the previous one has been picked. A step that waits for a pick slot therefore delays the next one only when it waits longer than the interval. No step is offered while a maintenance walk is waiting for its last operations. A full pass at the full size takes 32,768 steps.

Reset and initialization
========================

The block has one clock and one reset, so a reset always resets the whole block. Asserting ``rst_ni`` abandons every transaction in flight on every request port and memory port and every APB access, and it loses the cache contents (dirty lines included), the monitors, the error log, the counters and every register. The request masters, the memory and the APB master must therefore be reset together with the block. During reset every valid output and ``irq_o`` is low.

After ``rst_ni`` is deasserted, each slice writes every tag entry invalid (``NUM_SETS`` cycles) and writes all 64 entries of its partition table copy with the reset values. Until every slice has finished, ``s_axi_awready_o``, ``s_axi_wready_o`` and ``s_axi_arready_o`` stay low, the memory ports issue nothing, and APB accesses are held with ``PREADY`` low. Initialization ends within ``NUM_SETS`` + 64 cycles of the deassertion, and a request or APB access presented in the first cycle after it ends is accepted normally. An APB access held over initialization completes one cycle after the request-port readies rise, later only by the wait states of its own that section "Registers" gives (a partition-table write, a monitor read).

Inside the block, reset is held through the second rising edge of ``clk_i`` after ``rst_ni`` is deasserted, because ``rst_ni`` passes through a reset synchronizer. An APB access may start in any cycle after the deassertion, including one whose setup phase falls at the first or second of those edges. Such an access is held like any other and completes after initialization.

Performance
===========

Throughput targets are per slice, with requests offered to that slice at one line request per cycle through the request ports.

.. list-table:: Performance targets
   :header-rows: 1
   :widths: 55 45

   * - measurement
     - target
   * - random reads that all hit, offered one per cycle, over 20,000 cycles
     - at least 0.95 lines per cycle
   * - the same with a 2:1 mix of read and write hits
     - at least 0.85 lines per cycle
   * - streaming read misses, clean victims
     - at least 0.70 lines per cycle
   * - streaming read misses, every victim dirty
     - at least 0.50 lines per cycle
   * - unloaded read hit, AR handshake to first R beat
     - at most 14 cycles
   * - partition of 8 ways with a working set of 75% of its ways while another partition streams misses at full rate
     - hit rate within 2 points of its rate when alone

The miss targets are measured with a memory that answers 80 cycles after AR with R and 80 cycles after the last W with B, is otherwise always ready, and has no bandwidth limit.

A line request that a slice cannot serve at once (for example because its MSHR's secondary list is full or its victim row is locked) is held inside the slice and retried when the reason goes away. A held request that has waited 1,024 cycles without the slice seeing its reason go away is retried anyway, so no request is held for good. Such a retry is counted in MON_REPLAY_BACKSTOP of its slice. With a memory of the latency above, the traffic of the targets leaves that count at 0, and a memory that takes much longer than 1,024 cycles per read can raise it, which costs pipeline slots but changes no data or response.

Registers
=========

The register block is an APB4 slave on ``clk_i`` with 32-bit registers at word offsets in a 64 KiB space. An access completes with no wait state unless noted below. A write with no wait state takes effect at the end of its setup phase. Writes must use ``PSTRB`` 4'b1111. ``PPROT`` is ignored. Reserved bits read as zero and ignore writes. A write-only register (access WO) reads as zero without error.

``PSLVERR`` is asserted, and the access has no effect, for:

* an address that no register occupies, or one with ``PADDR[1:0]`` not zero,
* a write to a register whose access is RO,
* a write with ``PSTRB`` other than 4'b1111,
* a write that carries an illegal value, as listed with each register.

A register with both RO and writable fields accepts writes and ignores the RO fields. Accesses are held with ``PREADY`` low from reset until initialization is done (see Reset and initialization) and while a monitor read waits for its slice. A partition-table write takes exactly one wait state.

The access column uses RO (read only), RW (read and write), W1C (write 1 to clear) and WO (write only, self-clearing). Masks in the register header are in place (already shifted). Values in the reset column that depend on the configuration are given for the full size and the layout build.

.. list-table:: Register summary
   :header-rows: 1
   :widths: 10 24 10 22 34

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ID
     - RO
     - 0x4B4E4C43
     - [31:0] IDENT ("KNLC" in ASCII)
   * - 0x0004
     - VERSION
     - RO
     - 0x00000100
     - [7:0] MINOR, [15:8] MAJOR
   * - 0x0008
     - CONFIG
     - RO
     - 0x0B10080A full, 0x08020102 layout
     - [7:0] PORTS, [15:8] CORE_PORTS, [23:16] SLICES, [27:24] SET_BITS
   * - 0x0010
     - STATUS
     - RO
     - 0x00000001
     - [0] INIT_DONE, [1] MAINT_BUSY, [2] POWER_BUSY
   * - 0x0020
     - IRQ_STATUS
     - W1C
     - 0x00000000
     - [0] CORR, [1] UNCORR, [2] MEM_ERR, [3] LOG_OVERFLOW, [4] MAINT_DONE, [5] POWER_DONE
   * - 0x0024
     - IRQ_ENABLE
     - RW
     - 0x00000000
     - same bits as IRQ_STATUS
   * - 0x0040
     - ERR_CNT_DATA_CORR
     - RO
     - 0x00000000
     - [31:0] COUNT
   * - 0x0044
     - ERR_CNT_DATA_UNCORR
     - RO
     - 0x00000000
     - [31:0] COUNT
   * - 0x0048
     - ERR_CNT_TAG_CORR
     - RO
     - 0x00000000
     - [31:0] COUNT
   * - 0x004C
     - ERR_CNT_TAG_UNCORR
     - RO
     - 0x00000000
     - [31:0] COUNT
   * - 0x0050
     - ERR_CNT_MEM_READ
     - RO
     - 0x00000000
     - [31:0] COUNT
   * - 0x0054
     - ERR_CNT_MEM_WRITE
     - RO
     - 0x00000000
     - [31:0] COUNT
   * - 0x0060
     - ERR_LOG_STATUS
     - W1C, RO
     - 0x00000000
     - [0] OVERFLOW (W1C), [11:8] COUNT (RO)
   * - 0x0064
     - ERR_LOG_INFO
     - RO
     - 0x00000000
     - [0] VALID, [3:1] KIND, [7:4] SLICE, [11:8] WAY, [14:12] GRANULE, [15] SCRUB, [17:16] RESP, [28:18] SET
   * - 0x0068
     - ERR_LOG_ADDR_LO
     - RO
     - 0x00000000
     - [31:6] ADDR (PA[31:6])
   * - 0x006C
     - ERR_LOG_ADDR_HI
     - RO
     - 0x00000000
     - [15:0] ADDR (PA[47:32])
   * - 0x0070
     - ERR_CTRL
     - WO
     - 0x00000000
     - [0] POP, [1] CLEAR_COUNTS
   * - 0x0080
     - ECC_INJECT
     - RW
     - 0x00000000
     - [0] ARM, [1] TARGET, [2] DOUBLE, [7:4] SLICE, [10:8] GRANULE, [22:16] BIT0, [30:24] BIT1
   * - 0x00A0
     - MAINT_CMD
     - RW
     - 0x00000000
     - [1:0] OP, [3:2] SCOPE, [13:8] PARTITION, [31] START (WO)
   * - 0x00A4
     - MAINT_BASE_LO
     - RW
     - 0x00000000
     - [31:6] ADDR (PA[31:6])
   * - 0x00A8
     - MAINT_BASE_HI
     - RW
     - 0x00000000
     - [15:0] ADDR (PA[47:32])
   * - 0x00AC
     - MAINT_SIZE
     - RW
     - 0x00000000
     - [31:0] LINES
   * - 0x00C0
     - SCRUB_CTRL
     - RW
     - 0x04000000
     - [0] ENABLE, [31:16] INTERVAL
   * - 0x00C4
     - INTERNAL_SHARE
     - RW
     - 0x00000004
     - [4:0] SLOTS
   * - 0x00D0
     - WAY_POWER
     - RW
     - 0x0000FFFF
     - [15:0] MASK
   * - 0x0100
     - MON_SELECT
     - RW
     - 0x00000000
     - [3:0] SLICE, [13:8] PARTITION
   * - 0x0104
     - MON_OCCUPANCY
     - RO
     - 0x00000000
     - [15:0] LINES
   * - 0x0108
     - MON_STASH_OCCUPANCY
     - RO
     - 0x00000000
     - [15:0] LINES
   * - 0x010C
     - MON_HITS
     - RO
     - 0x00000000
     - [31:0] COUNT
   * - 0x0110
     - MON_MISSES
     - RO
     - 0x00000000
     - [31:0] COUNT
   * - 0x0114
     - MON_MEM_BYTES_LO
     - RO
     - 0x00000000
     - [31:0] COUNT (bits 31:0)
   * - 0x0118
     - MON_MEM_BYTES_HI
     - RO
     - 0x00000000
     - [15:0] COUNT (bits 47:32)
   * - 0x011C
     - MON_REPLAY_BACKSTOP
     - RO
     - 0x00000000
     - [31:0] COUNT
   * - 0x1000 + 16n
     - PART_WAY_MASK[n]
     - RW
     - 0x0000FFFF
     - [15:0] MASK
   * - 0x1004 + 16n
     - PART_QUOTA[n]
     - RW
     - 0x80008000 full, 0x10001000 layout
     - [15:0] CAPACITY, [31:16] STASH
   * - 0x1008 + 16n
     - PART_REGULATOR[n]
     - RW
     - 0x00400100
     - [8:0] RATE, [27:16] BURST, [31] ENABLE

The partition table occupies entries n = 0 to 63, so it spans 0x1000 to 0x13FF. Offset 0x100C + 16n is unmapped.

Identification and status
-------------------------

CONFIG reads back the build parameters. PORTS is ``NUM_PORTS``, CORE_PORTS is ``NUM_CORE_PORTS``, SLICES is ``NUM_SLICES`` and SET_BITS is log2(``NUM_SETS``). The ways per slice are always 16 and are not reported.

STATUS.INIT_DONE always reads 1, because no access completes before initialization ends. It is there so that software can poll it without knowing that rule. MAINT_BUSY is 1 from the write that starts a maintenance command until the command completes. POWER_BUSY is 1 from a WAY_POWER write that changes the mask until every slice has finished the change.

Interrupts
----------

.. list-table:: IRQ_STATUS bits
   :header-rows: 1
   :widths: 8 18 74

   * - bit
     - name
     - set when
   * - 0
     - CORR
     - a correctable data or tag error is counted
   * - 1
     - UNCORR
     - an uncorrectable data or tag error is counted
   * - 2
     - MEM_ERR
     - a memory read or write response other than OKAY is counted
   * - 3
     - LOG_OVERFLOW
     - an error record is dropped because the log is full
   * - 4
     - MAINT_DONE
     - a maintenance command completes
   * - 5
     - POWER_DONE
     - a way power change completes

A status bit is set by its event whether or not it is enabled, and stays set until software writes 1 to it. An event in the same cycle as the clearing write leaves the bit set. The interrupt output is ``irq_o = |(IRQ_STATUS & IRQ_ENABLE)``, taken from a register, so it follows a write of IRQ_STATUS or IRQ_ENABLE at the clock edge that completes the write, and an event one cycle after the event sets its bit. ``irq_o`` is a level and stays high until the enabled bits are cleared.

Error counters and error log
----------------------------

Every detected error event increments exactly one counter by one. Counters saturate at 0xFFFFFFFF and are cleared together by writing ERR_CTRL.CLEAR_COUNTS. Counters never miss an event, even when several slices report in one cycle. The events are defined in ECC at the ports and in Memory ports.

Each event also produces a record for the error log, a FIFO of 8 records. ERR_LOG_INFO, ERR_LOG_ADDR_LO and ERR_LOG_ADDR_HI show the oldest record, and ERR_LOG_INFO.VALID is 0 when the log is empty. Writing ERR_CTRL.POP removes the oldest record (a pop of an empty log does nothing). When a record arrives with the log full, the record is dropped, ERR_LOG_STATUS.OVERFLOW and IRQ_STATUS.LOG_OVERFLOW are set, and the counter still counts the event. ERR_LOG_STATUS.COUNT gives the number of records held (0 to 8). Software reads a record by reading the three record registers and then writing POP. Records from several slices in one cycle enter the log in slice order.

.. list-table:: Error record fields
   :header-rows: 1
   :widths: 14 86

   * - field
     - meaning
   * - KIND
     - 0 data correctable, 1 data uncorrectable, 2 tag correctable, 3 tag uncorrectable, 4 memory read error, 5 memory write error
   * - SLICE
     - slice that detected the error
   * - WAY
     - way of the line (data and tag kinds), 0 for memory kinds
   * - GRANULE
     - lowest 64-bit granule with an error of the record's kind (data kinds): the lowest uncorrectable granule for kind 1 and the lowest correctable one for kind 0. It is 0 for the other kinds.
   * - SCRUB
     - 1 if the scrubber found the error
   * - RESP
     - the memory's ``RRESP`` or ``BRESP`` (memory kinds), 0 otherwise
   * - SET
     - set index of the line (bits above log2(``NUM_SETS``) read 0)
   * - ADDR
     - line address PA[47:6] for memory and data kinds. It is 0 for tag kinds because the tag itself is in doubt.

ECC error injection
-------------------

ECC_INJECT arms a flip of one or two bits in the next write of a data row or of a tag entry in one slice. The flip is applied to the stored codeword only, so the value written is otherwise correct and the error is found by the next access that reads it.

.. list-table:: ECC_INJECT fields
   :header-rows: 1
   :widths: 14 86

   * - field
     - meaning
   * - ARM
     - write 1 to arm, write 0 to disarm. Reads 1 while armed and clears itself when the flip is applied.
   * - TARGET
     - 0 data, 1 tag
   * - DOUBLE
     - 0 flips BIT0 only, 1 flips BIT0 and BIT1
   * - SLICE
     - slice in which the flip is applied
   * - GRANULE
     - data granule (0 to 7) of the row whose codeword is flipped, ignored for tags
   * - BIT0, BIT1
     - bit positions in the codeword, counted from bit 0 of the payload

A data codeword is 72 bits: data bits 0 to 63 of the granule, then its 8 check bits at positions 64 to 71. A tag codeword is the tag entry payload followed by its 7 check bits. The payload is valid (bit 0), dirty (bit 1), stash (bit 2), partition (bits 8:3) and the tag from bit 9 up, so the codeword is 47 bits at the full size (31-bit tag) and 50 bits at the layout size (34-bit tag).

The next data write is any write of a row of a data bank of that slice (full-line write, read-modify-write, fill or ECC correction). The next tag write is any write of one tag way entry of that slice, whatever its cause. When one operation writes several tag ways, the lowest way written takes the flip. Any write to ECC_INJECT replaces a pending request. A write while ARM reads 0 takes effect with no wait state. A write while ARM reads 1 is held with PREADY low for four cycles, in which the armed request is withdrawn from its slice, and then takes effect. The slice may be applying the armed flip just as that write arrives. The flip is then applied once and counts for the old request, and the new value is armed afterwards as a request of its own, so the write is never lost and neither request flips twice. For example, a write of a new data flip that lands in the cycle the old one is written to the bank leaves one flipped row from the old request, ARM reads 1 after the write, and the new flip goes to the next data write of its slice. To get two flips in a row, software waits until ARM reads 0 before it writes the second request. Whether a replaced request was applied before it was withdrawn shows only in the error it leaves behind. A write with ARM set is illegal when SLICE is not below ``NUM_SLICES``, a bit position is not below the codeword width, or DOUBLE is set with BIT0 equal to BIT1.

Maintenance commands
--------------------

Software writes MAINT_BASE_LO, MAINT_BASE_HI and MAINT_SIZE, then writes MAINT_CMD with START set. The command latches all four registers when it starts, so they can be rewritten while it runs. STATUS.MAINT_BUSY is 1 until completion, when IRQ_STATUS.MAINT_DONE is set.

.. list-table:: MAINT_CMD fields
   :header-rows: 1
   :widths: 14 86

   * - field
     - meaning
   * - OP
     - 1 clean, 2 invalidate, 3 clean and invalidate (0 is illegal with START)
   * - SCOPE
     - 0 PA range, 1 partition, 2 all (3 is illegal with START)
   * - PARTITION
     - partition for SCOPE 1
   * - START
     - write 1 to start the command. Reads 0.

The range is MAINT_SIZE.LINES lines from the line at MAINT_BASE. A write with START is illegal while STATUS.MAINT_BUSY is 1, with OP 0 or SCOPE 3, or for SCOPE 0 with LINES 0 or with a range that runs past PA 2^48. A write of MAINT_CMD without START only stores OP, SCOPE and PARTITION.

Scrubber and internal share
---------------------------

SCRUB_CTRL.ENABLE starts the scrubber in every slice, and INTERVAL is the number of cycles between the offers of two scrub steps of one slice (1 to 65,535, and 0 is illegal). The reset interval is 1,024 cycles. The scrubber is off after reset so that directed tests see no background accesses.

INTERNAL_SHARE.SLOTS limits maintenance, scrub, ECC-correction and way power-down operations to at most SLOTS picks in any 16 consecutive cycles of a slice, whether or not requests are waiting. SLOTS is 1 to 16 (16 means no limit), and 0 or a value above 16 is illegal. For example, with the reset value 4 a full-size clean of all lines needs at least 4 x 32,768 cycles in each slice.

When a maintenance command or a way power-down and the scrubber both have an operation ready in a slice, the two take turns, so each gets at least every second of the internal picks that go to either of them. A scrub step that waits for its turn is offered once the walk operation ahead of it has been picked. For example, with SLOTS 1, the scrubber at INTERVAL 1 and no ECC corrections, a clean of all lines gets one pick in every 32 cycles of each slice.

Way power
---------

WAY_POWER.MASK has bit w set for every powered way. A write that clears a bit powers that way down in every slice, and a write that sets a bit powers it up (see Way power-down and power-up). STATUS.POWER_BUSY is 1 until every slice has finished, and IRQ_STATUS.POWER_DONE is then set. A write while STATUS.POWER_BUSY is 1 is illegal. A write that does not change the mask completes at once and sets POWER_DONE. A write that changes several bits is carried out one way at a time, lowest way first. A slice never runs a power change and a maintenance command at the same time. A command started during a power change waits until the way being changed is done and then runs before the remaining ways, and a power change written during a command waits for the command to complete. No allocation picks a way from the end of the write that clears its bit, even while its change waits.

Monitors
--------

MON_SELECT picks the slice and partition whose monitors the MON registers return. A read of a MON register other than MON_SELECT is sent to the selected slice over the status bus, and ``PREADY`` stays low until the slice answers. A write of MON_SELECT with SLICE not below ``NUM_SLICES`` is illegal.

.. list-table:: Monitor values (per slice and partition)
   :header-rows: 1
   :widths: 26 74

   * - register
     - value
   * - MON_OCCUPANCY
     - valid lines of the partition in the slice
   * - MON_STASH_OCCUPANCY
     - valid lines of the partition with the stash bit set
   * - MON_HITS
     - line requests of the partition that hit, wrapping at 2^32
   * - MON_MISSES
     - line requests of the partition that missed, wrapping at 2^32
   * - MON_MEM_BYTES_LO, MON_MEM_BYTES_HI
     - bytes moved on the memory port for the partition, wrapping at 2^48
   * - MON_REPLAY_BACKSTOP
     - held requests of the slice that were retried after waiting 1,024 cycles (see Performance), wrapping at 2^32. It counts per slice, and MON_SELECT.PARTITION has no effect on it.

A read of MON_MEM_BYTES_LO fetches all 48 bits and holds the upper 16 bits. A following read of MON_MEM_BYTES_HI returns the held bits without asking the slice, so the pair is consistent. The hit, miss, byte and backstop counters are never cleared except by reset, and software works with differences. The counting rules are in Partitions.

Partition table
---------------

Each of the 64 partitions has three registers. A write takes one wait state and is sent to every slice's copy of the table in the cycle in which ``PREADY`` is high. Every request that a slice picks after that cycle sees the new value, and requests already in the tag pipeline finish with the old one. The reset value of PART_QUOTA holds the lines per slice in both fields, so it depends on the configuration.

.. list-table:: Partition entry fields
   :header-rows: 1
   :widths: 22 78

   * - field
     - meaning
   * - MASK
     - ways in which the partition may allocate
   * - CAPACITY
     - capacity quota in lines per slice, 0 to lines per slice (32,768 full size, 4,096 layout)
   * - STASH
     - stash quota in lines per slice, same range
   * - RATE
     - tokens added per 256 cycles, 1 to 256
   * - BURST
     - largest token balance, 1 to 4,095 tokens
   * - ENABLE
     - 1 turns the regulator on

A quota above the lines per slice, RATE 0 or above 256, and BURST 0 are illegal. Every write of PART_REGULATOR refills the bucket of that partition to BURST in every slice. The regulator is defined in Partitions.
