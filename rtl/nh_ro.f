ro/nh_ro_ffs.v
ro/nh_ro_age.v
ro/nh_ro_pages.v
ro/nh_ro_abort.v
ro/nh_ro_feed.v
ro/nh_ro_out.v
ro/nh_ro.v
