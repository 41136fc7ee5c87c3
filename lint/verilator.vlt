`verilator_config

// The shared include file defines every derived width, depth and offset of
// the block, and each unit reads only the few it needs. The -match keeps
// the waiver on the included file, where a plain -file waiver is lost.
lint_off -rule UNUSEDPARAM -file "*rtl/include/acf_defs.vh" -match "*"

// Every unit takes the whole build parameter list so that the top level
// passes it alike to each. A unit reads only the field constant and the
// feature switches that concern it.
lint_off -rule UNUSEDPARAM -file "*rtl/acf_*.v" -match "*'FCR'"
lint_off -rule UNUSEDPARAM -file "*rtl/acf_*.v" -match "*'ERASURE_EN'"
lint_off -rule UNUSEDPARAM -file "*rtl/acf_*.v" -match "*'ENCODER_EN'"
lint_off -rule UNUSEDPARAM -file "*rtl/acf_*.v" -match "*'DETECT_EN'"
lint_off -rule UNUSEDPARAM -file "*rtl/acf_*.v" -match "*'HISTOGRAM_EN'"

// The register-file macros are 64 bits wide, so a RAM whose width is not a
// multiple of 64 leaves the top bits of its last macro column unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/acf_ram_1r1w.v" -match "*'rd_data_padded'*"

// Link layer: the same holds for its include file and for the parameter
// list that every link unit takes.
lint_off -rule UNUSEDPARAM -file "*rtl/include/acf_link_defs.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*rtl/link/acf_link_*.v" -match "*'CRC_POLY'"
lint_off -rule UNUSEDPARAM -file "*rtl/link/acf_link_*.v" -match "*'TX_FLITS'"
lint_off -rule UNUSEDPARAM -file "*rtl/link/acf_link_*.v" -match "*'RX_FLITS'"
lint_off -rule UNUSEDPARAM -file "*rtl/link/acf_link_*.v" -match "*'CRC_W'"

// Lane block: the same holds for its include file and for the parameter
// list that every lane unit takes from the top.
lint_off -rule UNUSEDPARAM -file "*rtl/include/acf_lane_defs.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*rtl/lane/acf_lane_*.v" -match "*'SPARE_LANES'"
lint_off -rule UNUSEDPARAM -file "*rtl/lane/acf_lane_*.v" -match "*'AM_PERIOD'"
lint_off -rule UNUSEDPARAM -file "*rtl/lane/acf_lane_*.v" -match "*'SKEW_WORDS'"
lint_off -rule UNUSEDPARAM -file "*rtl/lane/acf_lane_*.v" -match "*'FIFO_DEPTH'"
lint_off -rule UNUSEDPARAM -file "*rtl/lane/acf_lane_*.v" -match "*'DATA_LANES'"

// The receive reset controller's state is the receive half's reset. Its
// flop feeds its own next state and the PHY side's synchronizer, and the
// PHY side's reset goes back to the clk side through a synchronizer, which
// is how each side follows the other.
lint_off -rule SYNCASYNCNET -file "*rtl/lane/acf_lane_rx_reset.v" -match "*'*u_rx_reset.rx_rst_n_q'*"
lint_off -rule SYNCASYNCNET -file "*rtl/lib/acf_sync_bit.v" -match "*'*u_rx_reset.u_phy_reset_sync.sync_out_q'*"
