# synthesis of the risk gate block, read after lpt_block.sdc

# Keep the position limit sum as one word. Left free, synthesis merges the
# four-term sum into its comparison with zero, and the equivalence check of
# the block finds no answer. Synthesis names the nets of the flattened block
# with a dot.
set_dont_touch [get_nets {u_risk_gate.excess[*]}]
