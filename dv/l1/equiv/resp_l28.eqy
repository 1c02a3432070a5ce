# ============================================================================
# resp_l28.eqy : equivalence of planted fault L28 in the response unit
# ============================================================================

# Run from the repository root after the fault's copy has been made:
#   dv/tools/mutants --block l1 run L28
#   eqy -f -d build/eqy_l28 dv/l1/equiv/resp_l28.eqy

# Each design starts from its own reset state. The held reset writes the
# reset values as initial values, and flops without reset start unknown.
[gold]
read_slang rtl/l1/yws_l1_pkg.sv rtl/yws_fifo.sv rtl/yws_lowest_set.sv rtl/l1/yws_l1_resp.sv --top yws_l1_resp
prep -flatten -top yws_l1_resp
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w
memory_map

[gate]
read_slang rtl/l1/yws_l1_pkg.sv rtl/yws_fifo.sv rtl/yws_lowest_set.sv build/mutants_l1/L28/rtl/l1/yws_l1_resp.sv --top yws_l1_resp
prep -flatten -top yws_l1_resp
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w
memory_map

# Record control state
# The reset value of record_accepted_q differs, so it cannot be a cut point.
# It and every net between it and the record valid, current record and
# gather flops stay inside one partition, where PDR finds the invariant.
[match *]
gold-nomatch /(record_valid_q|record_accepted_q|current_record_q|pending_valid_q|pending_target_q|pending_d2|target_d1|target_valid_d1|open_d1|open_record_d1|gather_d1|replay_match_d1|free_lowest_d1|free_x|release_data_d2|release_free_d2|release_accept_d2|done_d2|empty_after_d2|u_free_lowest\..*|g_record\[\d+\]\.(state_en|gather_en)|g_match\[\d+\]\..*)/
gate-nomatch /(record_valid_q|record_accepted_q|current_record_q|pending_valid_q|pending_target_q|pending_d2|target_d1|target_valid_d1|open_d1|open_record_d1|gather_d1|replay_match_d1|free_lowest_d1|free_x|release_data_d2|release_free_d2|release_accept_d2|done_d2|empty_after_d2|u_free_lowest\..*|g_record\[\d+\]\.(state_en|gather_en)|g_match\[\d+\]\..*)/

# Strategies
[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 1200
