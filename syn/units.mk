# A unit runs with the parameters that flt_toe gives its instance, besides CFG.
# flt_tso has two instances in flt_tso_pair, and flt_tso_retx is the
# retransmission path with its smaller buffer.
UNIT_TOP_flt_tso_retx    = flt_tso
UNIT_PARAMS_flt_tso_retx = BUF_BEATS 512
UNIT_PARAMS_flt_axi      = N_WR 3 N_RD 5 WR_AFTER_READS 3'b010 RD_BEFORE_WRITES 5'b01100
UNIT_PARAMS_flt_sched    = SACK_SKIP 1'b1
