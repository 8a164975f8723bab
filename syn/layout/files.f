-f rtl/sau_cluster.f
syn/layout/sau_cluster_layout.sv
