-f dv/unit/ptrwalk/files.f
