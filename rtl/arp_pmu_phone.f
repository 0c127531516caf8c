-f rtl/arp_pmu.f
rtl/top/arp_pmu_phone.sv
