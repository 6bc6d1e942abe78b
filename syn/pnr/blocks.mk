# blocks of the reduced build, each laid out alone from syn/pnr/config.mk
#
# A block is one unit that lpt_top instances, at the parameters it has there,
# or a few units of under about 5,000 cells together. Its top is a wrapper in
# syn/pnr/blocks, and its RTL is rtl/lpt_reduced.f.

# about largest first, so that the longest layouts start first
PNR_ALL_BLOCKS := index_est kalman risk_gate feed_decoder_0 feed_decoder_1 \
  feed_decoder_2 order_tx_0 order_tx_1 decision event_log hdr_parser_0 \
  hdr_parser_1 hdr_parser_2 hdr_parser_3 inst_lookup rx_0 rx_1 rx_2 rx_3 \
  control fut_book resp_decoder tcp_session_0 tcp_session_1
PNR_BLOCKS ?= $(PNR_ALL_BLOCKS)

PNR_BUILD = $(BUILD)/pnr

# top module and wrapper of each block
$(foreach block,$(PNR_ALL_BLOCKS),$(eval PNR_TOP_$(block) := lpt_blk_$(block)))
$(foreach block,$(PNR_ALL_BLOCKS),$(eval PNR_SOURCES_$(block) := syn/pnr/blocks/lpt_blk_$(block).sv))

# synthesis constraints of a block beside the block SDC
PNR_SYNTH_SDC_risk_gate := syn/pnr/blocks/lpt_blk_risk_gate.sdc

# synthesized netlist, synthesis stages and routed netlist of a block
pnr_netlist = $(PNR_BUILD)/$(1)/synth/$(1).v
pnr_stages = $(PNR_BUILD)/$(1)/synth/stages
pnr_routed = $(PNR_BUILD)/$(1)/flow/results/asap7/$(1)/base/6_final.v
