# =============================================================================
# m05.eqy : trigger table with the m05 fault against the product
# =============================================================================
# Run from a folder where gold/ is the product and gate/ the mutated copy.
# The table is cut to four tags. The flag is left unmatched, so the partition
# of the busy flag that it feeds holds both copies. The wrapper's phase count
# and crossing-aligned reset are matched and added to that partition alone,
# because every other partition is proved with them free, by induction.

[gold]
read_verilog -sv -D LROC_TAG_W=2 -D LROC_TAGS=4 -D LROC_BUSY_SLOTS=3 -I gold/rtl gold/rtl/lib/lroc_fifo.v gold/rtl/lib/lroc_ram.v gold/rtl/lroc_trig.v gold/rtl/lroc_trig_drain.v gold/rtl/lroc_trig_queue.v gold/rtl/lroc_trig_window.v gold/rtl/lroc_trig_timeout.v gold/dv/mutants/proofs/lroc_trig_eqtop.sv
prep -top lroc_trig_eqtop
flatten
techmap t:$shiftx
setundef -zero
opt_clean

[gate]
read_verilog -sv -D LROC_TAG_W=2 -D LROC_TAGS=4 -D LROC_BUSY_SLOTS=3 -I gate/rtl gate/rtl/lib/lroc_fifo.v gate/rtl/lib/lroc_ram.v gate/rtl/lroc_trig.v gate/rtl/lroc_trig_drain.v gate/rtl/lroc_trig_queue.v gate/rtl/lroc_trig_window.v gate/rtl/lroc_trig_timeout.v gold/dv/mutants/proofs/lroc_trig_eqtop.sv
prep -top lroc_trig_eqtop
flatten
techmap t:$shiftx
setundef -zero
opt_clean

[match *]
nodefault
gold-match clk_per
gold-match rst_in
gold-match rst_bx_in
gold-match phase_start
gold-match s_trig_valid
gold-match s_trig_tag
gold-match s_trig_first
gold-match s_req_valid
gold-match s_req_tag
gold-match clear
gold-match ecr
gold-match inj_trig
gold-match bcnt
gold-match bc_err
gold-match desync
gold-match gap
gold-match cfg_window
gold-match cfg_request_mode
gold-match cfg_timeout
gold-match col_done
gold-match cw_trig
gold-match m_ev_valid
gold-match m_ev_desc
gold-match m_ev_ready
gold-match s_ev_done
gold-match s_cap_drop
gold-match m_ev_close
gold-match m_ev_mreset
gold-match busy
gold-match trig_lost
gold-match tag_err
gold-match req_err
gold-match timeout
gold-match evcnt
gold-match next_tag
gold-match started_reg
gold-match phase_reg
gold-match rst_per_reg
gold-match rst_bx_reg
gold-nomatch u_trig.few_free_reg
gold-match u_trig.*_reg

[partition *]
amend started_reg u_trig.busy_reg
amend phase_reg u_trig.busy_reg
amend rst_per_reg u_trig.busy_reg
amend rst_bx_reg u_trig.busy_reg

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 10
engine abc pdr
