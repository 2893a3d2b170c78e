==================================
Kaimai-PCC interface specification
==================================

Kaimai-PCC sits between the 32 cores of a server compute die and the die's
power delivery, clock generation and management firmware. It runs on one
400 MHz clock. The fast path turns each core's droop detector code into a
clock-stretch level and a dispatch-slot limit within a few cycles, and a
predictor throttles a domain's dispatch from the slots its cores use as a
load step starts. The slow
path estimates power every microsecond, splits the socket budget every
control period, and moves the voltage and frequency of the eight domains
through a safe sequence.

This document gives everything you can see at the ports and registers, with
the timing and arithmetic needed to predict the outputs. The sections after
the port list describe each function in the order of the signal flow.

Configuration
=============

Every module takes one configuration struct, ``kpc_pkg::kpc_cfg_t``. The
default configuration below is the shipped one. Reduced configurations build
the same RTL with fewer cores, domains and partitions.

.. list-table::
   :header-rows: 1

   * - Field
     - Default
     - Meaning
   * - ``NumCores``
     - 32
     - Cores, one droop channel and one sensor each
   * - ``NumDomains``
     - 8
     - Voltage and frequency domains
   * - ``CoresPerDomain``
     - 4
     - Core ``c`` belongs to domain ``c / CoresPerDomain``
   * - ``NumParts``
     - 8
     - Power partitions
   * - ``NumEvents``
     - 16
     - Event deltas per core
   * - ``NumTaps``
     - 63
     - Taps of the droop thermometer code
   * - ``NumSensors``
     - 32
     - Temperature sensors, sensor ``i`` belongs to core ``i``
   * - ``BootRatio``
     - 20
     - Ratio requested when DVFS resynchronizes after reset
   * - ``WindowCycles``, ``PeriodWindows``, ``BucketWindows``
     - 400, 100, 1000
     - Reset values of the timebase
   * - ``DispatchReset``
     - 15
     - Dispatch limit during and after reset
   * - ``RingDepth``
     - 64
     - Buckets in the sustained-current ring

Ports
=====

Request and response structs are type parameters of ``kpc_top``. Their
defaults are the ``kpc_pkg`` types named below. Every port is synchronous to
``clk_i`` except ``rst_ni`` and ``prochot_ni``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 22 48

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - 400 MHz clock
   * - ``rst_ni``
     - in
     - logic
     - Active-low reset, asserted asynchronously, released through a
       two-flop synchronizer
   * - ``core_i[c].droop_code``
     - in
     - 63 bits
     - Thermometer code of core ``c``'s droop detector, every cycle
   * - ``core_i[c].evt_valid``
     - in
     - logic
     - One-cycle strobe, the deltas of core ``c`` are valid
   * - ``core_i[c].evt_delta[e]``
     - in
     - 16 x 16 bits
     - Event counts of the last window
   * - ``core_i[c].slots``
     - in
     - 4 bits
     - Dispatch slots core ``c`` used in the cycle, 0 to 15, sampled every
       cycle
   * - ``core_o[c].stretch``
     - out
     - 2 bits
     - Clock-stretch level of core ``c``
   * - ``core_o[c].dispatch``
     - out
     - 4 bits
     - Dispatch-slot limit of core ``c``, 15 is unlimited
   * - ``vr_req_o[d]``
     - out
     - ``vr_req_t`` (req, code[7:0])
     - Voltage code request to the regulator controller of domain ``d``
   * - ``vr_rsp_i[d]``
     - in
     - ``vr_rsp_t`` (ack)
     - Regulator acknowledge, four-phase
   * - ``cg_req_o[d]``
     - out
     - ``cg_req_t`` (req, ratio[5:0])
     - Frequency ratio request to the clock generator of domain ``d``
   * - ``cg_rsp_i[d]``
     - in
     - ``cg_rsp_t`` (lock)
     - Clock generator lock, four-phase
   * - ``sensor_i[s]``
     - in
     - 12 bits
     - Temperature sensor codes, monotonic in temperature
   * - ``prochot_ni``
     - in
     - logic
     - PROCHOT, active low, asynchronous
   * - ``plat_pwr_limit_i``
     - in
     - 24 bits
     - Platform power limit, 2^-10 W per LSB
   * - ``plat_cur_limit_i``
     - in
     - 16 bits
     - Platform current limit of the socket, 2^-6 A per LSB
   * - ``axi_req_i``
     - in
     - ``axi_req_t``
     - AXI4-Lite requests with the 4-bit requester ID in the AW and AR user
       fields
   * - ``axi_rsp_o``
     - out
     - ``axi_rsp_t``
     - AXI4-Lite responses
   * - ``irq_o``
     - out
     - logic
     - Level interrupt to management firmware
   * - ``d2d_tx_req_o``
     - out
     - ``d2d_tx_req_t`` (valid, msg)
     - Message to the die-to-die sideband, taken in a cycle with valid and
       ready both high
   * - ``d2d_tx_rsp_i``
     - in
     - ``d2d_tx_rsp_t`` (ready)
     - The sideband takes the message in this cycle
   * - ``d2d_rx_i``
     - in
     - ``d2d_rx_t`` (link_up, valid, msg)
     - Link-up of the sideband and a message from the peer die, taken in
       every cycle with valid high

The three sideband types are the type parameters ``d2d_tx_req_t``,
``d2d_tx_rsp_t`` and ``d2d_rx_t`` of ``kpc_top``, after ``cg_rsp_t``. Their
message ``d2d_msg_t`` has 75 bits.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Grant
     - Report
   * - ``kind``
     - 1
     - 0
     - 1
   * - ``tag``
     - 2
     - Tag of the grant
     - Tag of the latest grant received
   * - ``value``
     - 24
     - Grant
     - Holding
   * - ``guar``
     - 24
     - 0
     - Guaranteed claim of the reporting die
   * - ``demand``
     - 24
     - 0
     - Demand (total claim) of the reporting die

The fields are packed in the order of the table, ``kind`` at the top. The
chapter Die-to-die budget exchange gives the protocol. A die that has no
peer, or that runs standalone, ties ``d2d_tx_rsp_i.ready`` to 1 and
``d2d_rx_i`` to 0.

Reset
=====

While ``rst_ni`` is low and in the first cycle after the synchronized reset
is released, the AXI ready signals are low, every stretch output is 0, every
dispatch limit is ``DispatchReset``, no regulator or clock-generator request
is raised and the interrupt is low. There is one reset domain, so a reset
always restarts the whole block. Droop response, capping, DVFS and the
budget guard start disabled and are enabled separately through CTRL. The
first DVFS enable after reset resynchronizes every domain (see the DVFS
section).

The block sends nothing on ``d2d_tx_req_o`` and ignores ``d2d_rx_i`` while
``rst_ni`` is low, in the first cycle after the synchronized reset is
released, and while ``d2d_rx_i.link_up`` is low.

Number formats
==============

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Power
     - Unsigned, 1 LSB = 2^-10 W. Per-core values 16 bits, partition,
       domain, socket, budget and limit values 24 bits
   * - Energy
     - 48-bit accumulators of per-window power, 1 LSB = 2^-10 W times one
       window
   * - Voltage
     - 8-bit code, 5 mV per step
   * - Frequency
     - 6-bit ratio
   * - Current
     - Unsigned, 1 LSB = 2^-6 A, 16 bits
   * - Temperature
     - 12-bit sensor code, monotonic in temperature
   * - Event weight
     - 12-bit unsigned, with a programmable right shift from the product sum
       to power

.. include:: spec/registers.rst

.. include:: spec/droop.rst

.. include:: spec/prediction.rst

.. include:: spec/estimation.rst

.. include:: spec/limits.rst

.. include:: spec/thermal.rst

.. include:: spec/allocation.rst

.. include:: spec/exchange.rst

.. include:: spec/pi.rst

.. include:: spec/dvfs.rst

.. include:: spec/telemetry.rst
