# =============================================================================
# m61.eqy : command decoder with the m61 fault against the product
# =============================================================================
# Run from a folder where gold/ is the product and gate/ the mutated copy.
# The sync flags are left unmatched, so the six registers that read them
# hold both copies. The wrapper's phase count and crossing-aligned reset are
# matched and added to those six partitions alone, because every other
# partition is proved with them free, by induction.

[gold]
read_verilog -sv -I gold/rtl gold/rtl/lroc_cmd.v gold/dv/mutants/proofs/lroc_cmd_eqtop.sv
prep -top lroc_cmd_eqtop
flatten
opt_clean

[gate]
read_verilog -sv -I gate/rtl gate/rtl/lroc_cmd.v gold/dv/mutants/proofs/lroc_cmd_eqtop.sv
prep -top lroc_cmd_eqtop
flatten
opt_clean

[match *]
nodefault
gold-match clk_per
gold-match rst_in
gold-match phase_start
gold-match cmd_i
gold-match chip_id
gold-match locked
gold-match bad_frame
gold-match m_trig_valid
gold-match m_trig_tag
gold-match m_trig_first
gold-match tags_checked
gold-match m_req_valid
gold-match m_req_tag
gold-match clear
gold-match bcr
gold-match ecr
gold-match inject
gold-match m_reg_wr_valid
gold-match m_reg_rd_valid
gold-match m_reg_addr
gold-match m_reg_wdata
gold-match started_reg
gold-match phase_reg
gold-match rst_per_reg
gold-nomatch u_cmd.sync_reg
gold-match u_cmd.*_reg

[partition *]
amend started_reg u_cmd.acc_state_reg
amend started_reg u_cmd.bad_run_reg
amend started_reg u_cmd.lock_sel_reg
amend started_reg u_cmd.locked_reg
amend started_reg u_cmd.ring_reg
amend started_reg u_cmd.slot_reg
amend phase_reg u_cmd.acc_state_reg
amend phase_reg u_cmd.bad_run_reg
amend phase_reg u_cmd.lock_sel_reg
amend phase_reg u_cmd.locked_reg
amend phase_reg u_cmd.ring_reg
amend phase_reg u_cmd.slot_reg
amend rst_per_reg u_cmd.acc_state_reg
amend rst_per_reg u_cmd.bad_run_reg
amend rst_per_reg u_cmd.lock_sel_reg
amend rst_per_reg u_cmd.locked_reg
amend rst_per_reg u_cmd.ring_reg
amend rst_per_reg u_cmd.slot_reg

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 10
engine abc pdr
