// RAID unit
+incdir+rtl/raid
rtl/raid/erf_raid_map.v
rtl/raid/erf_raid_acc.v
rtl/raid/erf_raid.v
