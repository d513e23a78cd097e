+incdir+include
ig/nh_ig_rot.v
ig/nh_ig_asm.v
ig/nh_ig_cut.v
ig/nh_ig_slots.v
ig/nh_ig_rd.v
ig/nh_ig.v
