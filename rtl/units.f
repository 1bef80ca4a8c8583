-f rtl/alert/alert.f
-f rtl/csr/csr.f
-f rtl/ingest/ingest.f
