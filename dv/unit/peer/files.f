dv/common/flt_frame_pkg.sv
dv/model/flt_ref_pkg.sv
dv/common/flt_pcap_pkg.sv
dv/common/flt_peer_pkg.sv
dv/unit/peer/tb_peer.sv
