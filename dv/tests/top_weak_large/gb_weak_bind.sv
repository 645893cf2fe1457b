// The weak-search monitor on the unit inside the large build
bind gb_weak_search gb_weak_mon #(
    .NCH(NCH)
) u_weak_mon (
    .*
);
