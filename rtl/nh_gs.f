+incdir+include
gs/nh_gs_mux.v
gs/nh_gs_line.v
gs/nh_gs_accept.v
gs/nh_gs_table.v
gs/nh_gs_head.v
gs/nh_gs_abort.v
gs/nh_gs.v
