-f rtl/crw_hn.f
-f dv/models/models.f
