// Cover checker binds
bind uvl_seq uvl_cover_seq u_cover_seq (.*);
bind uvl_occ uvl_cover_occ u_cover_occ (.*);
bind uvl_guard_log uvl_cover_guard u_cover_guard (.*);
bind uvl_guard_health uvl_cover_health u_cover_health (.*);
bind uvl_guard uvl_cover_backstop u_cover_backstop (.*);
bind uvl_guard_count uvl_cover_count u_cover_count (.*);
bind uvl_access_regs uvl_cover_access u_cover_access (.*);
bind uvl_xmask uvl_cover_xmask u_cover_xmask (.*);
bind uvl_diag uvl_cover_diag u_cover_diag (.*);
bind uvl_handshake uvl_cover_handshake u_cover_handshake (.*);
bind uvl_compact uvl_cover_compact u_cover_compact (.*);
bind uvl_misr uvl_cover_misr u_cover_misr (.*);
bind uvl_guard_stimulus uvl_cover_stimulus u_cover_stimulus (.*);
