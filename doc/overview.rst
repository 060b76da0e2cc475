Tody-RC design overview
=======================

Tody-RC is a PCI Express 4.0 root complex with four x4 root ports at 16 GT/s.
The CPU reaches the ports' devices through one 512-bit AXI4 subordinate for
MMIO and ECAM, and the devices reach memory through two 512-bit AXI4
managers. An APB port holds the implementation registers. The block ends at
each port's MAC, and the whole block runs on one clock.

Block diagram
-------------

::

                  AXI4 subordinate (MMIO, ECAM)                    APB
                               |                                    |
                         tdy_axi_out  <-- windows, bridges --   tdy_regs
                               |                                    |
   +---------------------------+------------------------------------+---+
   | tdy_port (one per root port)                                       |
   |  TX  tdy_axi_out -> tdy_tag (NP) -> tdy_ord_tx -> tdy_dll -> MAC    |
   |  RX  MAC -> tdy_dll -> tdy_inb_chk -> tdy_rxq -> tdy_ord_rx         |
   |         -> tdy_cpl (completions), tdy_inb (to AXI), tdy_msg        |
   |  tdy_cfg  tdy_err  tdy_dpc                                         |
   +--------------------------------------------------------------------+

Units
-----

=================  ============  =================================================  ====================
Unit               Instances     Job                                                Specification
=================  ============  =================================================  ====================
``tdy_axi_out``    1             outbound windows, ECAM, TLP headers, read           outbound.rst
                                 tracker, AXI response order
``tdy_tag``        per port      tags, completion-buffer lines, timeouts, CRS        completions.rst
                                 retry, flush
``tdy_cpl``        per port      completion checks and reassembly                    completions.rst
``tdy_ord_tx``     per port      transmit queues, ordering, credits, stall timer     transmit.rst
``tdy_dll``        per port      data link layer                                     link_layer.rst
``tdy_inb_chk``    per port      receive checks, route class, fence                  inbound.rst
``tdy_rxq``        per port      receive buffer and credit return                    inbound.rst
``tdy_ord_rx``     per port      receive ordering and dispatch                       inbound.rst
``tdy_cfg``        per port      Type 1 header, PCI Express and MSI capabilities     config_space.rst
``tdy_err``        per port      AER-style logging and root error reporting          errors.rst
``tdy_msg``        per port      MSI delivery, INTx, PME, messages sent, root-port   messages.rst
                                 interrupt
``tdy_inb``        per port      inbound host writes and reads, completions,         inbound_dma.rst
                                 UR and CA completions
``tdy_axi_mst``    2             AXI manager shared by a port pair                   inbound_dma.rst
``tdy_dpc``        per port      containment trigger, flush, release                 containment.rst
``tdy_regs``       1             APB decode, control registers, RAS summary          registers.rst
``tdy_p2p``        1             peer routing between the ports (``P2P_EN``)         peer.rst
``tdy_ecrc_gen``   per port      ECRC generation on transmit (``ECRC_EN``)           transmit.rst
=================  ============  =================================================  ====================

Inside ``tdy_port``, ``tdy_dll`` and ``tdy_inb`` sit next to four submodules.
These hold no registers of their own, only the units below and a few gates
(the completion split, the link requests and the containment trigger):

=================  =================================================================
Submodule          Contains
=================  =================================================================
``tdy_port_rx``    ``tdy_inb_chk``, ``tdy_rxq``, ``tdy_ord_rx`` and the split of
                   completions between ``tdy_cpl`` and ``tdy_p2p``
``tdy_port_tx``    the three ``tdy_tx_merge`` queue input merges, ``tdy_ord_tx`` and
                   ``tdy_ecrc_gen``
``tdy_port_req``   ``tdy_tag`` and ``tdy_cpl``
``tdy_port_ctl``   the link requests, ``tdy_cfg``, ``tdy_err``, ``tdy_dpc`` and
                   ``tdy_msg``
=================  =================================================================

Build options
-------------

``P2P_EN``, ``ECRC_EN`` and ``HOTPLUG_EN`` are top-level parameters. Lint and
tests run on the full build and on the build with all three at 0.

* Without peer-to-peer, every inbound memory request goes through the inbound
  windows, and the ACS registers read as zero.
* Without ECRC, a received digest is ignored and none is generated.
* Without hot-plug, Slot Implemented reads 0 and the slot registers are absent.

Link-down sequence
------------------

A port leaves DL_Active when the MAC drops ``i_link_up``, for any reason. We
then do the following, in this order of effect:

#. The data link layer resets its sequence numbers, replay buffer pointers
   and credits, and discards a partially received packet.
#. The receive path discards its queued TLPs and partial packets.
#. The transmit queues are emptied, and while the port is down they accept
   and discard whatever arrives, so no unit upstream waits on a dead port.
#. The tag unit answers every outstanding request with UR, walking its 64
   entries one per cycle, and answers any request that arrives while the port
   is down at once. A walk that still runs when the port is back in
   DL_Active holds new requests at its input until it ends. Entries that
   ended early are quarantined until the next timeout interval passes or the
   flush completes.
#. ``tdy_axi_out`` answers new requests for the port as UR without a TLP until
   the port is back in DL_Active.

A surprise down is a link loss while DL_Active that neither software (Link
Disable, Secondary Bus Reset) nor containment requested, and, in hot-plug
builds, that happens while the slot still reads present. It is logged as a
fatal uncorrectable error.

Containment sequence
--------------------

Containment follows DPC. The trigger is an unmasked uncorrectable error at the
enabled severity, an ERR_FATAL or ERR_NONFATAL message at that severity, a
surprise down, a transmit stall or a software trigger. The receive check stage
closes the inbound fence on the cycle it accepts a triggering TLP, so the
triggering TLP and every TLP after it are discarded, and memory sees a prefix
of the device's posted stream. Errors found later, in the completion unit,
close the fence when they are detected. The port then holds its link
disabled, runs the link-down flush with SLVERR instead of UR for the answers
it gives after the trigger, and answers new
requests with SLVERR until software releases it by clearing the trigger
status. The release waits for the flush to finish and for the link to go
down. The link then retrains, flow control initialises and configuration
requests work again. ``tdy_dpc`` holds the trigger status, the link disable,
the flush status and the release (containment.rst).
