-f rtl/alert/alert.f
-f rtl/csr/csr.f
