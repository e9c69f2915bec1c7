-f dv/top/selftest.f
