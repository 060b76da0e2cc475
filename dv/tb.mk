# TOP-LEVEL TESTBENCH
# One Verilator model per build, with tests and seeds chosen by plusargs
TB_BUILD ?= $(BUILD)/tb
# Compile jobs per model; empty shares make's job server
TB_JOBS ?=
TB_FULL_F ?= $(RTL_F)
TB_MIN_F ?= $(RTL_MIN_F)
TB_REGS_INC ?= include
TB_SEED ?= 1
TB_TESTS ?= tb_selftest tb_mem_selftest tb_dma_selftest tb_dll_loopback ecam_rp ecam_ep mmio errors late_cpl link_err link_loss block_reset stall enum_model enum_link enum dma_split dma_malformed dma_ur_ca dma_wr_tput dma_rd_tput dma_wr_pass_rd dma_prodcons dma_prodcons_ro dma_prodcons_ido dma_strict dma_link_err dma_rx_full dma_reset dma_random dpc_fatal dpc_linkdown dpc_fence dpc_sw dpc_reset_edge dpc_misuse dpc_midtlp dpc_late_cpl dpc_rollover dpc_crs_switch dpc_isolation dpc_fatal_short dpc_linkdown_short msi_4k msi_multi intx pme root_irq ecrc_rx ecrc_gen ecrc_replay hp_events hp_surprise hp_edges hp_reinsert hp_w1c_race hp_switch_insert
# Known failing tests, as test (both builds) or config/test: run and reported,
# listed in the README, counted as known failures, not failing the run
TB_KNOWN_FAIL ?= full/p2p_cpl_loss_stall full/p2p_cpl_loss_no_credit
# Known failing trace checks, as config/test: listed in the README, not failing trace-check
TB_TRACE_KNOWN_FAIL ?=
# Peer-to-peer and ACS
TB_TESTS += p2p_model_selftest p2p_wr p2p_wr64 p2p_rd p2p_mix p2p_tput p2p_acs p2p_cpl p2p_s1 p2p_r8 p2p_linkdown p2p_stall p2p_source_dpc p2p_ecrc
# Meeting points of the interface specification
TB_TESTS += meet_cpu_wr_rd meet_inb_wr_rd meet_inb_two_ports meet_peer_cpu meet_dpc_out_burst meet_release meet_peer_ack
# Link epochs of inbound reads, peer reads at a target going down, read tracker
# sharing and immediate answers behind held reads, 10-bit tags of inbound
# reads, RO completions
TB_TESTS += dma_rd_epoch p2p_rd_linkdown rd_tracker_share imm_behind_held dma_rd_tag10 dma_rd_tput_tag10 dma_random_tag10 dma_cpl_ro_pass
# Containment with 512-byte reads held and R backpressure, and the throughput
# measure against itself
TB_TESTS += dpc_fatal_long dpc_linkdown_long dpc_short_self dpc_long_self
# Inbound read depth, peer completions into a full completion region, a link
# lost between a peer read's completion and its Ack, and one lost while that
# completion waits in the receive buffer
TB_TESTS += dma_rd_depth p2p_cpl_region p2p_cpl_ack_loss p2p_cpl_held_loss
# Requests and messages from below that the block refuses or drops, and the
# Nak that answers PM_Active_State_Request_L1
TB_TESTS += rx_unsupported
# Ack and Nak outside the replay window, DLLPs with a bad CRC, and completions
# under finite completion credits returned slowly
TB_TESTS += acknak_outside_window bad_dllp_dropped cpl_credits_finite nak_during_replay
# A TLP prefix whose bits fall where a header has TD
TB_TESTS += dma_prefix_td
# An MSI behind a 4 KB write while the managers hold AWREADY low
TB_TESTS += msi_4k_aw_held
# Host writes queued behind a peer write that its target does not take, at a
# source that is contained or loses its link
TB_TESTS += p2p_held_contain p2p_held_linkdown
# Configuration and I/O writes behind earlier posted writes, and the UpdateFC
# of a starved posted type
TB_TESTS += np_write_order updatefc_starved
# Tags of reads flushed by a transmit stall with the link up, and own reads
# beside peer reads in the completion region of an even port
TB_TESTS += stall_flush_tags own_read_hold
# Completions with and without RO behind posted writes held by the link
TB_TESTS += dma_cpl_ro_posted
# Edges of the repaired rules: the UpdateFC of a starved NP type, repeated stall
# flushes with 5-bit tags, peer TLPs of a lost link beside new traffic, own and
# peer reads against the completion-region pool, and configuration and I/O
# writes among posted writes of other IDs
TB_TESTS += updatefc_starved_np_cpl stall_flush_repeat p2p_cut_then_live own_peer_room_stress np_write_mixed_ids
# A short read behind a long one that waits for an earlier write, while a later
# write's W data waits for the short read's R data
TB_TESTS += rd_later_write
# Peer reads whose target is disabled, contained or lost between two splits,
# and the bytes still owed in the block's completion after delivered splits
TB_TESTS += p2p_cpl_loss_linkdown p2p_cpl_loss_contain p2p_cpl_loss_split p2p_cpl_loss_owed
# A peer completion discarded by a stall flush of its requester's port before
# the completer's link is lost, and a contained completer beside a requester
# port that takes no completion
TB_TESTS += p2p_cpl_loss_stall p2p_cpl_loss_no_credit
TB_CONFIGS ?= full min

TB_SRCS := $(wildcard dv/tb/*.cpp) $(wildcard dv/tests/*.cpp)
TB_DEPS := $(TB_SRCS) $(wildcard dv/tb/*.h) $(TB_REGS_INC)/tdy_rc_regs.h $(wildcard rtl/*.sv rtl/*/*.sv)
# Statements per C++ file of a model. Every file first loads the root class's
# precompiled header (about 100 MB), so larger files compile the full model in
# 548 CPU seconds instead of 694 at 4,000.
TB_SPLIT ?= 40000
TB_VFLAGS = --cc --exe --build $(if $(TB_JOBS),-j $(TB_JOBS)) --assert -O2 --top-module tdy_rc \
  -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique --output-split $(TB_SPLIT) --output-split-cfuncs 500
# The mutant step builds its top-level models at -O0 and without coverage,
# because each of them runs one test
TB_OPT ?= -O2
TB_CFLAGS := -std=c++17 $(TB_OPT) -I$(abspath dv/tb) -I$(abspath $(TB_REGS_INC))
TB_MIN_PARAMS := -GP2P_EN=0 -GECRC_EN=0 -GHOTPLUG_EN=0
# Both models carry line coverage and the cover points of dv/cover, and every
# test writes its counters next to its log (see dv/coverage.mk)
TB_COV_VFLAGS = $(COV_VFLAGS)
TB_COV_SRCS := $(sort $(wildcard dv/cover/*.sv))
TB_DEPS += $(TB_COV_SRCS)

.PHONY: tb-build tb-test

tb-build: $(TB_BUILD)/full/Vtb $(TB_BUILD)/min/Vtb

$(TB_BUILD)/full/Vtb: $(TB_DEPS) $(TB_FULL_F)
	mkdir -p $(TB_BUILD)/full
	+verilator $(TB_VFLAGS) $(TB_COV_VFLAGS) -F $(TB_FULL_F) $(TB_COV_SRCS) -CFLAGS "$(TB_CFLAGS) -DTDY_FULL_BUILD=1" \
	  --Mdir $(TB_BUILD)/full -o Vtb $(abspath $(TB_SRCS))

$(TB_BUILD)/min/Vtb: $(TB_DEPS) $(TB_MIN_F)
	mkdir -p $(TB_BUILD)/min
	+verilator $(TB_VFLAGS) $(TB_COV_VFLAGS) -F $(TB_MIN_F) $(TB_COV_SRCS) $(TB_MIN_PARAMS) -CFLAGS "$(TB_CFLAGS) -DTDY_FULL_BUILD=0" \
	  --Mdir $(TB_BUILD)/min -o Vtb $(abspath $(TB_SRCS))

# Every test runs alone from random initial state and leaves a log, a packet
# trace and its result next to the model. Tests run in parallel under make -j,
# and tb-test lists the results in order.
TB_RUNS := $(foreach config,$(TB_CONFIGS),$(addprefix $(TB_BUILD)/$(config)/,$(TB_TESTS)))

$(addsuffix .result,$(TB_RUNS)): %.result: tb-build
	@rm -f $@
	@if $(dir $*)Vtb +test=$(notdir $*) +seed=$(TB_SEED) +trace=$*.trace \
	    +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) +verilator+coverage+file+$*.dat > $*.log 2>&1; then \
	  echo pass > $@; \
	else \
	  echo fail > $@; \
	fi

tb-test: $(addsuffix .result,$(TB_RUNS))
	@passed=0; failed=0; known=0; \
	for config in $(TB_CONFIGS); do \
	  for test in $(TB_TESTS); do \
	    out=$(TB_BUILD)/$$config/$$test; \
	    case " $(TB_KNOWN_FAIL) " in *" $$test "*|*" $$config/$$test "*) expect=fail ;; *) expect=pass ;; esac; \
	    if [ "$$(cat $$out.result 2>/dev/null)" = pass ]; then \
	      echo "PASS $$config $$test"; passed=$$((passed + 1)); \
	      [ $$expect = pass ] || echo "  known failure passed: update the known-issues list"; \
	    elif [ $$expect = fail ]; then \
	      echo "KNOWN FAIL $$config $$test: $$(grep -m1 '^FAIL' $$out.log || tail -n 1 $$out.log)"; \
	      known=$$((known + 1)); \
	    else \
	      echo "FAIL $$config $$test: $$(grep -m1 '^FAIL' $$out.log || tail -n 1 $$out.log)"; \
	      failed=$$((failed + 1)); \
	    fi; \
	  done; \
	done; \
	echo "top level: $$passed passed, $$failed failed, $$known known failures"; \
	[ $$failed -eq 0 ]
