+incdir+rtl/include
rtl/data/apl_amo.v
rtl/data/apl_data_array.v
rtl/data/apl_data_dest.v
rtl/data/apl_data_ecc.v
rtl/data/apl_data_fill.v
rtl/data/apl_data_in.v
rtl/data/apl_data_job.v
rtl/data/apl_data_place.v
rtl/data/apl_data_rdq.v
rtl/data/apl_data_sched.v
rtl/data/apl_data.v
