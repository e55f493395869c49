+incdir+rtl/include
+incdir+rtl
rtl/smp_calib.v
rtl/smp_cand_dec.v
rtl/smp_crc8.v
rtl/smp_frame_mon.v
rtl/smp_l1.v
rtl/smp_l1_copy.v
rtl/smp_l1_rec.v
rtl/smp_l1_ro.v
rtl/smp_link.v
rtl/smp_link_rx.v
rtl/smp_mult.v
rtl/smp_out_fmt.v
rtl/smp_overlap.v
rtl/smp_ram_2c.v
rtl/smp_ram_2p.v
rtl/smp_ram_sp.v
rtl/smp_rate.v
rtl/smp_rate_acc.v
rtl/smp_regs.v
rtl/smp_rst_sync.v
rtl/smp_secded_dec.v
rtl/smp_secded_enc.v
rtl/smp_sort.v
rtl/smp_sort_net.v
rtl/smp_spy.v
rtl/smp_sync.v
rtl/smp_sync_buf.v
rtl/smp_timing.v
rtl/smp_top.v
rtl/smp_xchg.v
