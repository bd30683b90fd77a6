; Interval of a code, one check for each width d in 1, 4, 5, 10 and 11.
; For a code c below 2^d, with c = 0 taken as 2^d, the bounds
; lo = floor((2c - 1) q / 2^(d+1)) + 1 and hi = floor((2c + 1) q / 2^(d+1)) satisfy
; 1 <= lo <= hi < lo + q and hi < 2q, and for every x below q,
; Compress_d(x) = c exactly when x or x + q lies in [lo, hi].
; The widths enter as constants (span = 2^d), so every product stays linear.
(set-logic QF_LIA)
(set-option :print-success false)

(declare-fun x () Int)
(declare-fun c () Int)
(declare-fun code () Int)
(declare-fun lo () Int)
(declare-fun hi () Int)
(declare-fun rounded () Int)
(declare-fun compressed () Int)
(declare-fun turns () Int)

(define-fun claim ((span Int)) Bool
  (and (<= 0 x) (< x 3329)
       (<= 0 c) (< c span)
       (= code (ite (= c 0) span c))
       ; lo - 1 and hi are the floors of (2 code -+ 1) q / 2^(d+1)
       (<= (* 2 span (- lo 1)) (- (* 6658 code) 3329))
       (< (- (* 6658 code) 3329) (* 2 span lo))
       (<= (* 2 span hi) (+ (* 6658 code) 3329))
       (< (+ (* 6658 code) 3329) (* 2 span (+ hi 1)))
       ; Compress_d(x) = floor((2^(d+1) x + q) / 2q) mod 2^d
       (<= (* 6658 rounded) (+ (* 2 span x) 3329))
       (< (+ (* 2 span x) 3329) (* 6658 (+ rounded 1)))
       (= compressed (- rounded (* span turns)))
       (<= 0 compressed) (< compressed span)))

(define-fun holds () Bool
  (and (<= 1 lo) (<= lo hi) (< hi (+ lo 3329)) (< hi 6658)
       (= (= compressed c)
          (or (and (<= lo x) (<= x hi)) (and (<= lo (+ x 3329)) (<= (+ x 3329) hi))))))

(push 1)
(assert (claim 2))
(assert (not holds))
(check-sat)
(pop 1)

(push 1)
(assert (claim 16))
(assert (not holds))
(check-sat)
(pop 1)

(push 1)
(assert (claim 32))
(assert (not holds))
(check-sat)
(pop 1)

(push 1)
(assert (claim 1024))
(assert (not holds))
(check-sat)
(pop 1)

(push 1)
(assert (claim 2048))
(assert (not holds))
(check-sat)
(pop 1)
