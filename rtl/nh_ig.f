+incdir+include
common/nh_ram_sp_tiled.v
ig/nh_ig_cut.v
ig/nh_ig_place.v
ig/nh_ig_open.v
ig/nh_ig_write.v
ig/nh_ig_slots.v
ig/nh_ig_rd.v
ig/nh_ig.v
