-f rtl/sau_cluster.f
