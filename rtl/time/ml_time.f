+incdir+rtl/include
rtl/lib/ml_sync.v
rtl/lib/ml_ram_sp.v
rtl/time/ml_time_base.v
rtl/time/ml_time_record.v
rtl/time/ml_time.v
