+incdir+../../rtl/include
../../rtl/gcr_idx_fn.v
../../rtl/gcr_idx.v
gcr_idx_lane.v
