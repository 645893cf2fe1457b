/* Wrong locks and lock time of the symbol edge search against CH_SF.SYM_PASSES */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>

void sss_model_trials(int seed, double chip_snr_db, int sf, int hist_log2, int sym_passes, int trials,
                      int recovery_symbols);
int sss_last_trials(void);
int sss_last_locked(void);
int sss_last_wrong(void);
double sss_last_mean_symbols(void);
long sss_last_max_symbols(void);

static double binomial_cdf(int k, int n, double p)
{
    double sum = 0.0;
    int i;
    for (i = 0; i <= k; i++)
        sum += exp(lgamma(n + 1.0) - lgamma(i + 1.0) - lgamma(n - i + 1.0) + i * log(p) + (n - i) * log1p(-p));
    return sum;
}

/* one-sided 95 % upper bound of a rate from k events in n (Clopper-Pearson) */
static double upper_bound(int k, int n)
{
    double lo = (double)k / n, hi = 1.0;
    int i;
    if (k >= n)
        return 1.0;
    for (i = 0; i < 60; i++) {
        double mid = 0.5 * (lo + hi);
        if (binomial_cdf(k, n, mid) > 0.05)
            lo = mid;
        else
            hi = mid;
    }
    return hi;
}

int main(int argc, char **argv)
{
    int trials = argc > 1 ? atoi(argv[1]) : 20000;
    double snr = argc > 2 ? atof(argv[2]) : -18.0;
    int sf = argc > 3 ? atoi(argv[3]) : 12;
    int seed = argc > 4 ? atoi(argv[4]) : 7;
    int chosen = -1;
    int passes;

    printf("SCAN symsync sf %d snr %.1f hist_log2 6 trials %d seed %d\n", sf, snr, trials, seed);
    for (passes = 0; passes <= 4; passes++) {
        double rate, bound;
        sss_model_trials(seed, snr, sf, 6, passes, trials, 0);
        rate = (double)sss_last_wrong() / sss_last_trials();
        bound = upper_bound(sss_last_wrong(), sss_last_trials());
        printf("PASSES %d final_passes %d trials %d locked %d wrong %d rate %.5f upper95 %.5f "
               "mean_symbols %.1f max_symbols %ld %s\n",
               passes, 64 << passes, sss_last_trials(), sss_last_locked(), sss_last_wrong(), rate, bound,
               sss_last_mean_symbols(), sss_last_max_symbols(), bound <= 1.0 / 200 ? "MEETS" : "MISSES");
        if (chosen < 0 && sss_last_locked() == sss_last_trials() && bound <= 1.0 / 200)
            chosen = passes;
    }
    if (chosen < 0)
        printf("CHOICE none meets 1 wrong lock in 200, take 4\n");
    else
        printf("CHOICE %d\n", chosen);
    return 0;
}
